// ============================================================================
// tb_dma.sv  Unit testbench of the DMA engine
// ============================================================================

// Model code computes in int and longint and updates its own state with
// blocking assignments inside clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// The test tasks, drivers and monitors share the test state on purpose.
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off PROCASSINIT */
module tb_dma;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import dma_tb_pkg::*;

  localparam longint unsigned CYCLE_LIMIT = 400000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awlock;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  logic                  issue_valid;
  dma_issue_t            issue;
  logic                  issue_ready;
  fetch_req_t            fetch_req;
  logic                  fetch_req_ready;
  fetch_rsp_t            fetch_rsp;
  gb_wr_req_t            gb_wr_req;
  logic                  gb_wr_ready;
  logic                  gb_wr_done;
  gb_rd_req_t            gb_rd_req;
  logic                  gb_rd_ready;
  gb_rd_rsp_t            gb_rd_rsp;
  tag_event_t            release_ev;
  tag_event_t            complete_ev;
  axi_err_t              err_ev;
  logic                  abort;
  logic                  abort_done;
  logic                  stop_req;
  logic                  idle;
  logic                  busy;
  logic                  stall;

  cpr_dma u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .o_axi_awid        (awid),
    .o_axi_awaddr      (awaddr),
    .o_axi_awlen       (awlen),
    .o_axi_awsize      (awsize),
    .o_axi_awburst     (awburst),
    .o_axi_awlock      (awlock),
    .o_axi_awcache     (awcache),
    .o_axi_awprot      (awprot),
    .o_axi_awvalid     (awvalid),
    .i_axi_awready     (awready),
    .o_axi_wdata       (wdata),
    .o_axi_wstrb       (wstrb),
    .o_axi_wlast       (wlast),
    .o_axi_wvalid      (wvalid),
    .i_axi_wready      (wready),
    .i_axi_bid         (bid),
    .i_axi_bresp       (bresp),
    .i_axi_bvalid      (bvalid),
    .o_axi_bready      (bready),
    .o_axi_arid        (arid),
    .o_axi_araddr      (araddr),
    .o_axi_arlen       (arlen),
    .o_axi_arsize      (arsize),
    .o_axi_arburst     (arburst),
    .o_axi_arlock      (arlock),
    .o_axi_arcache     (arcache),
    .o_axi_arprot      (arprot),
    .o_axi_arvalid     (arvalid),
    .i_axi_arready     (arready),
    .i_axi_rid         (rid),
    .i_axi_rdata       (rdata),
    .i_axi_rresp       (rresp),
    .i_axi_rlast       (rlast),
    .i_axi_rvalid      (rvalid),
    .o_axi_rready      (rready),
    .i_issue_valid     (issue_valid),
    .i_issue           (issue),
    .o_issue_ready     (issue_ready),
    .i_fetch_req       (fetch_req),
    .o_fetch_req_ready (fetch_req_ready),
    .o_fetch_rsp       (fetch_rsp),
    .o_gb_wr_req       (gb_wr_req),
    .i_gb_wr_ready     (gb_wr_ready),
    .i_gb_wr_done      (gb_wr_done),
    .o_gb_rd_req       (gb_rd_req),
    .i_gb_rd_ready     (gb_rd_ready),
    .i_gb_rd_rsp       (gb_rd_rsp),
    .o_release         (release_ev),
    .o_complete        (complete_ev),
    .o_err             (err_ev),
    .i_abort           (abort),
    .i_abort_done      (abort_done),
    .i_stop_req        (stop_req),
    .o_idle            (idle),
    .o_busy            (busy),
    .o_stall           (stall)
  );

  dma_axi_slave u_mem (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_awid    (awid),
    .i_awaddr  (awaddr),
    .i_awlen   (awlen),
    .i_awsize  (awsize),
    .i_awburst (awburst),
    .i_awlock  (awlock),
    .i_awcache (awcache),
    .i_awprot  (awprot),
    .i_awvalid (awvalid),
    .o_awready (awready),
    .i_wdata   (wdata),
    .i_wstrb   (wstrb),
    .i_wlast   (wlast),
    .i_wvalid  (wvalid),
    .o_wready  (wready),
    .o_bid     (bid),
    .o_bresp   (bresp),
    .o_bvalid  (bvalid),
    .i_bready  (bready),
    .i_arid    (arid),
    .i_araddr  (araddr),
    .i_arlen   (arlen),
    .i_arsize  (arsize),
    .i_arburst (arburst),
    .i_arlock  (arlock),
    .i_arcache (arcache),
    .i_arprot  (arprot),
    .i_arvalid (arvalid),
    .o_arready (arready),
    .o_rid     (rid),
    .o_rdata   (rdata),
    .o_rresp   (rresp),
    .o_rlast   (rlast),
    .o_rvalid  (rvalid),
    .i_rready  (rready)
  );

  dma_gbuf_model u_gbuf (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_wr_req   (gb_wr_req),
    .o_wr_ready (gb_wr_ready),
    .o_wr_done  (gb_wr_done),
    .i_rd_req   (gb_rd_req),
    .o_rd_ready (gb_rd_ready),
    .o_rd_rsp   (gb_rd_rsp)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  typedef struct {
    bit              store;
    sys_addr_t       sys;
    int unsigned     gaddr;
    int unsigned     bytes;
    int unsigned     n1;
    int unsigned     n2;
    longint unsigned s1;
    longint unsigned s2;
    int unsigned     g1;
    int unsigned     g2;
    int unsigned     tag;
    bit              issued;
    bit              released;
    bit              completed;
  } tcmd_t;

  typedef struct {
    sys_addr_t   addr;
    int unsigned cmds;
  } tfetch_t;

  // Row as seen on AR or AW: next beat address, beats left and its ID
  typedef struct {
    sys_addr_t   next;
    int unsigned beats;
    int unsigned id;
  } trow_t;

  typedef struct {
    word_t     data;
    logic      last;
    sys_addr_t addr;
  } fbeat_t;

  int unsigned     errors;
  longint unsigned cycle;
  tcmd_t           cmds [$];
  int              issue_q [$];
  tfetch_t         fetch_q [$];
  fbeat_t          fetch_exp [$];
  axi_err_t        err_seen [$];
  word_t           exp_gb     [gaddr_t];
  int unsigned     exp_gb_cmd [gaddr_t];
  logic [7:0]      exp_mem     [sys_addr_t];
  int unsigned     exp_mem_cmd [sys_addr_t];
  int unsigned     issue_pct;
  sys_addr_t       store_ptr;
  sys_addr_t       fetch_ptr;
  int unsigned     fetch_beats;
  bit              watch_first_ar;
  int              first_ar_id;
  bit              stop_check;
  bit              abort_check;
  longint unsigned aw_taken;
  longint unsigned w_bursts;
  bit              w_in_burst;
  int unsigned     stops_with_writes;
  int unsigned     words_checked;
  int unsigned     bytes_checked;
  int unsigned     errs_matched;
  int unsigned     cmds_done;
  trow_t           ar_rows [$];
  trow_t           aw_rows [$];
  int unsigned     row_seq;
  bit              seq_check;
  int unsigned     bursts_checked;

  function automatic void fail(string msg);
    errors++;
    $error("tb: %s", msg);
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "tb: watchdog, %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic sys_addr_t row_sys(tcmd_t c, int unsigned j2, int unsigned j1);
    return c.sys + sys_addr_t'(c.s2 * j2) + sys_addr_t'(c.s1 * j1);
  endfunction

  function automatic gaddr_t row_gaddr(tcmd_t c, int unsigned j2, int unsigned j1);
    return gaddr_t'(c.gaddr + c.g2 * j2 + c.g1 * j1);
  endfunction

  function automatic int unsigned row_words(tcmd_t c);
    return (c.bytes + WORD_BYTES - 1) / WORD_BYTES;
  endfunction

  // Expected gbuf words of a load and memory bytes of a store
  function automatic void expect_cmd(int idx);
    tcmd_t c;
    c = cmds[idx];
    for (int unsigned j2 = 0; j2 < c.n2; j2++) begin
      for (int unsigned j1 = 0; j1 < c.n1; j1++) begin
        sys_addr_t rs;
        gaddr_t    rg;
        rs = row_sys(c, j2, j1);
        rg = row_gaddr(c, j2, j1);
        for (int unsigned k = 0; k < row_words(c); k++) begin
          word_t w;
          w = '0;
          if (c.store) begin
            w = u_gbuf.rd_word(gaddr_t'(rg + k));
          end
          for (int unsigned i = 0; i < WORD_BYTES; i++) begin
            int unsigned b;
            b = k * WORD_BYTES + i;
            if (b < c.bytes) begin
              if (c.store) begin
                if (exp_mem.exists(rs + sys_addr_t'(b))) fail("store rows overlap in test");
                exp_mem[rs + sys_addr_t'(b)]     = w[8*i+:8];
                exp_mem_cmd[rs + sys_addr_t'(b)] = idx;
              end else begin
                w[8*i+:8] = init_byte(rs + sys_addr_t'(b));
              end
            end
          end
          if (!c.store) begin
            if (exp_gb.exists(gaddr_t'(rg + k))) fail("load rows overlap in test");
            exp_gb[gaddr_t'(rg + k)]     = w;
            exp_gb_cmd[gaddr_t'(rg + k)] = idx;
          end
        end
      end
    end
  endfunction

  // gbuf words of a store's rows, changed once the store is released
  function automatic void scribble_source(tcmd_t c);
    for (int unsigned j2 = 0; j2 < c.n2; j2++) begin
      for (int unsigned j1 = 0; j1 < c.n1; j1++) begin
        for (int unsigned k = 0; k < row_words(c); k++) begin
          word_t w;
          for (int i = 0; i < WORD_W / 32; i++) w[32*i+:32] = $urandom();
          u_gbuf.mem[gaddr_t'(row_gaddr(c, j2, j1)+k)] = w;
        end
      end
    end
  endfunction

  function automatic bit load_landed(int idx);
    foreach (exp_gb[a]) begin
      if (exp_gb_cmd[a] == idx) begin
        if (!u_gbuf.mem.exists(a) || u_gbuf.mem[a] !== exp_gb[a]) return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit store_landed(int idx);
    foreach (exp_mem[a]) begin
      if (exp_mem_cmd[a] == idx) begin
        if (!u_mem.written.exists(a) || u_mem.mem[a] !== exp_mem[a]) return 0;
      end
    end
    return 1;
  endfunction

  // ==========================================================================
  // Command generation
  // ==========================================================================
  int unsigned gb_ptr;

  function automatic bit new_cmd(bit store, bit long_rows, int unsigned max_bytes);
    tcmd_t       c;
    int unsigned wpr;
    int unsigned foot;
    c = '{default: 0};
    c.store = store;
    if (long_rows) begin
      c.bytes = $urandom_range(max_bytes, 3000);
      c.n1    = $urandom_range(2, 1);
      c.n2    = 1;
    end else begin
      c.bytes = $urandom_range(300, 1);
      c.n1    = $urandom_range(4, 1);
      c.n2    = $urandom_range(3, 1);
    end
    wpr = (c.bytes + WORD_BYTES - 1) / WORD_BYTES;
    if (store) begin
      c.g1 = $urandom_range(wpr + 2);
      c.g2 = $urandom_range(c.n1 * wpr + 2);
      c.s1 = c.bytes + $urandom_range(100);
      c.s2 = c.n1 * c.s1 + $urandom_range(300);
      c.sys = store_ptr + sys_addr_t'($urandom_range(PAGE_BYTES - 1));
      store_ptr = c.sys + sys_addr_t'(c.s2 * c.n2) + sys_addr_t'(4 * PAGE_BYTES);
    end else begin
      c.g1 = wpr + $urandom_range(2);
      c.g2 = (c.n1 - 1) * c.g1 + wpr + $urandom_range(3);
      c.s1 = chance(20) ? longint'($urandom_range(32'h0010_0000)) : longint'($urandom_range(c.bytes + 200));
      c.s2 = chance(20) ? longint'($urandom()) : longint'($urandom_range(4 * c.bytes + 500));
      c.sys = {1'b0, 7'($urandom()), $urandom()};
    end
    foot = (c.n2 - 1) * c.g2 + (c.n1 - 1) * c.g1 + wpr;
    if (gb_ptr + foot > GBUF_WORDS) return 0;
    c.gaddr = gb_ptr;
    gb_ptr  = gb_ptr + foot + $urandom_range(4);
    c.tag   = cmds.size();
    cmds.push_back(c);
    return 1;
  endfunction

  // Fills the gbuf sources of the batch's stores and builds expectations
  function automatic void prepare_batch();
    foreach (cmds[i]) begin
      if (cmds[i].store) begin
        scribble_source(cmds[i]);
      end
    end
    foreach (cmds[i]) begin
      expect_cmd(i);
    end
  endfunction

  function automatic void new_fetch();
    tfetch_t f;
    f.cmds = $urandom_range(FETCH_MAX_CMDS, 1);
    if ((fetch_ptr % PAGE_BYTES) + f.cmds * CMD_BYTES > PAGE_BYTES) begin
      fetch_ptr = (fetch_ptr / PAGE_BYTES + 1) * PAGE_BYTES;
    end
    f.addr    = fetch_ptr;
    fetch_ptr = fetch_ptr + sys_addr_t'(f.cmds * CMD_BYTES);
    fetch_q.push_back(f);
  endfunction

  function automatic void clear_batch();
    cmds.delete();
    issue_q.delete();
    fetch_q.delete();
    fetch_exp.delete();
    err_seen.delete();
    exp_gb.delete();
    exp_gb_cmd.delete();
    exp_mem.delete();
    exp_mem_cmd.delete();
    u_mem.clear_log();
    u_gbuf.clear_log();
    gb_ptr = $urandom_range(64);
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================
  function automatic dma_issue_t pack(tcmd_t c);
    dma_issue_t p;
    p                  = '0;
    p.tag              = tag_t'(c.tag);
    p.cmd.opcode       = OP_DMA;
    p.cmd.store        = c.store;
    p.cmd.sys_addr_lo  = c.sys[31:0];
    p.cmd.sys_addr_hi  = c.sys[39:32];
    p.cmd.gbuf_addr    = 16'(c.gaddr);
    p.cmd.row_bytes    = 16'(c.bytes);
    p.cmd.count1       = 16'(c.n1);
    p.cmd.count2       = 16'(c.n2);
    p.cmd.sys_stride1  = 32'(c.s1);
    p.cmd.sys_stride2  = 32'(c.s2);
    p.cmd.gbuf_stride1 = 16'(c.g1);
    p.cmd.gbuf_stride2 = 16'(c.g2);
    return p;
  endfunction

  int issue_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid     <= 1'b0;
      fetch_req.valid <= 1'b0;
    end else begin
      if (issue_valid && issue_ready) begin
        cmds[issue_idx].issued = 1;
        queue_rows(cmds[issue_idx]);
        issue_valid <= 1'b0;
      end
      if ((!issue_valid || issue_ready) && issue_q.size() != 0 && chance(issue_pct)) begin
        issue_idx = issue_q.pop_front();
        issue_valid <= 1'b1;
        issue       <= pack(cmds[issue_idx]);
      end

      if (fetch_req.valid && fetch_req_ready) begin
        for (int unsigned b = 0; b < fetch_req.cmds * CMD_BYTES / WORD_BYTES; b++) begin
          fbeat_t fb;
          fb.addr = fetch_req.addr + sys_addr_t'(b * WORD_BYTES);
          for (int i = 0; i < WORD_BYTES; i++)
          fb.data[8*i+:8] = init_byte(fb.addr + sys_addr_t'(i));
          fb.last = b == fetch_req.cmds * CMD_BYTES / WORD_BYTES - 1;
          fetch_exp.push_back(fb);
        end
        fetch_req.valid <= 1'b0;
      end
      if ((!fetch_req.valid || fetch_req_ready) && fetch_q.size() != 0 && chance(10)) begin
        tfetch_t f;
        f = fetch_q.pop_front();
        fetch_req.valid <= 1'b1;
        fetch_req.addr  <= f.addr;
        fetch_req.cmds  <= 4'(f.cmds);
      end
    end
  end

  // ==========================================================================
  // Row order and burst coverage
  // ==========================================================================
  // Rows take IDs 0, 1, 2, 3, 0, ... in command order, loads and stores alike.
  // The bursts of a row must cover its beats in order on that one ID.
  function automatic void queue_rows(tcmd_t c);
    for (int unsigned j2 = 0; j2 < c.n2; j2++) begin
      for (int unsigned j1 = 0; j1 < c.n1; j1++) begin
        trow_t     r;
        sys_addr_t rs;
        rs      = row_sys(c, j2, j1);
        r.beats = (rs % WORD_BYTES + c.bytes + WORD_BYTES - 1) / WORD_BYTES;
        rs[WORD_OFS_W-1:0] = '0;
        r.next  = rs;
        r.id    = row_seq % AXI_NUM_IDS;
        row_seq++;
        if (c.store) aw_rows.push_back(r);
        else ar_rows.push_back(r);
      end
    end
  endfunction

  function automatic void restart_rows();
    ar_rows.delete();
    aw_rows.delete();
    row_seq = 0;
  endfunction

  function automatic void check_burst(input string ch, ref trow_t rows[$], input sys_addr_t addr,
                                      input int unsigned len, input int unsigned id);
    if (rows.size() == 0) begin
      fail($sformatf("%s burst at %h with no row pending", ch, addr));
      return;
    end
    if (addr != rows[0].next || id != rows[0].id || len + 1 > rows[0].beats) begin
      fail($sformatf(
           "%s burst id %0d addr %h len %0d, row expects id %0d addr %h, %0d beats",
           ch,
           id,
           addr,
           len,
           rows[0].id,
           rows[0].next,
           rows[0].beats
           ));
      return;
    end
    bursts_checked++;
    rows[0].next  = rows[0].next + sys_addr_t'((len + 1) * WORD_BYTES);
    rows[0].beats = rows[0].beats - (len + 1);
    if (rows[0].beats == 0) void'(rows.pop_front());
  endfunction

  always @(posedge clk) begin
    if (rst_n && seq_check) begin
      if (arvalid && arready && araddr < FETCH_BASE)
        check_burst("AR", ar_rows, araddr, arlen, arid);
      if (awvalid && awready) check_burst("AW", aw_rows, awaddr, awlen, awid);
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  function automatic int find_tag(int unsigned tag);
    foreach (cmds[i]) begin
      if (cmds[i].tag == tag && cmds[i].issued && !cmds[i].completed) return i;
    end
    return -1;
  endfunction

  // A burst is new in a cycle when the channel was idle or took a burst in
  // the cycle before.
  logic arvalid_q;
  logic awvalid_q;
  logic ar_new;
  logic aw_new;

  assign ar_new = arvalid && (!arvalid_q || arready_q);
  assign aw_new = awvalid && (!awvalid_q || awready_q);

  logic arready_q;
  logic awready_q;

  always @(posedge clk) begin
    arvalid_q <= arvalid;
    awvalid_q <= awvalid;
    arready_q <= arready;
    awready_q <= awready;
    if (!rst_n) begin
      arvalid_q <= 1'b0;
      awvalid_q <= 1'b0;
    end else begin
      if (release_ev.valid) begin
        int i;
        i = find_tag(release_ev.tag);
        if (i < 0 || cmds[i].released) begin
          fail($sformatf("release of tag %0d that is not live", release_ev.tag));
        end else begin
          cmds[i].released = 1;
          if (!cmds[i].store && !load_landed(i) && !abort) begin
            fail($sformatf("load tag %0d released before its words landed", release_ev.tag));
          end
          if (cmds[i].store) scribble_source(cmds[i]);
        end
      end
      if (complete_ev.valid) begin
        int i;
        i = find_tag(complete_ev.tag);
        if (i < 0) begin
          fail($sformatf("completion of tag %0d that is not live", complete_ev.tag));
        end else if (!cmds[i].released) begin
          fail($sformatf("tag %0d completed before release", complete_ev.tag));
        end else begin
          cmds[i].completed = 1;
          cmds_done++;
          if (!abort && !(cmds[i].store ? store_landed(i) : load_landed(i))) begin
            fail($sformatf("tag %0d completed before its data landed", complete_ev.tag));
          end
        end
      end
      if (err_ev.valid) begin
        err_seen.push_back(err_ev);
      end
      if (fetch_rsp.valid) begin
        if (fetch_exp.size() == 0) begin
          fail("unexpected fetch response");
        end else begin
          fbeat_t    fb;
          bit [1:0]  resp;
          fb   = fetch_exp.pop_front();
          resp = u_mem.fetch_resp.exists(fb.addr) ? u_mem.fetch_resp[fb.addr] : 2'b00;
          fetch_beats++;
          if (fetch_rsp.data !== fb.data || fetch_rsp.last !== fb.last ||
              fetch_rsp.resp !== axi_resp_e'(resp)) begin
            fail($sformatf(
                 "fetch beat at %h: data %s last %0d resp %0d (expected %0d, %0d)",
                 fb.addr,
                 fetch_rsp.data === fb.data ? "ok" : "bad",
                 fetch_rsp.last,
                 fetch_rsp.resp,
                 fb.last,
                 resp
                 ));
          end
        end
      end
      // First data row, load or store, after a reset or an abort
      if (watch_first_ar && arvalid && araddr < FETCH_BASE) begin
        first_ar_id    = arid;
        watch_first_ar = 0;
      end else if (watch_first_ar && awvalid) begin
        first_ar_id    = awid;
        watch_first_ar = 0;
      end
      // The engine sends the W beats of a burst only after its AW
      if (wvalid && wready) begin
        if (!w_in_burst) begin
          if (w_bursts >= aw_taken) fail("W burst started before its AW was taken");
          w_bursts++;
        end
        w_in_burst = !wlast;
      end
      if (awvalid && awready) aw_taken++;
      if (stop_check && (ar_new || aw_new)) begin
        fail("new AR or AW while the stop request is high");
      end
      if (abort_check && ((ar_new && araddr < FETCH_BASE) || aw_new)) begin
        fail($sformatf("new data burst at %h during abort", ar_new ? araddr : awaddr));
      end
      if (idle && (u_mem.rd_out() != 0 || u_mem.wr_out() != 0 || wvalid)) begin
        fail("idle with bursts outstanding");
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic bit all_done();
    foreach (cmds[i]) begin
      if (!cmds[i].completed) return 0;
    end
    return fetch_q.size() == 0 && fetch_exp.size() == 0 && !fetch_req.valid;
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_done(string what, int unsigned limit);
    int unsigned n;
    n = 0;
    while (!all_done() || u_mem.rd_out() != 0 || u_mem.wr_out() != 0) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        $fatal(1, "tb: %s did not finish in %0d cycles", what, limit);
      end
    end
    wait_cycles(20);
  endtask

  function automatic bit addr_in_cmd(tcmd_t c, sys_addr_t a);
    for (int unsigned j2 = 0; j2 < c.n2; j2++) begin
      for (int unsigned j1 = 0; j1 < c.n1; j1++) begin
        sys_addr_t rs;
        rs = row_sys(c, j2, j1);
        rs[WORD_OFS_W-1:0] = '0;
        if (a - rs < sys_addr_t'(c.bytes + WORD_BYTES)) return 1;
      end
    end
    return 0;
  endfunction

  // partial: only what was written is compared (aborted work)
  task automatic check_batch(string name, bit partial);
    // gbuf words
    foreach (u_gbuf.wr_count[a]) begin
      if (!exp_gb.exists(a)) begin
        fail($sformatf("%s: unexpected gbuf write at %0d", name, a));
      end else begin
        if (u_gbuf.wr_count[a] != 1)
          fail($sformatf("%s: gbuf word %0d written %0d times", name, a, u_gbuf.wr_count[a]));
        if (u_gbuf.mem[a] !== exp_gb[a]) begin
          fail($sformatf(
               "%s: gbuf word %0d = %h, expected %h (tag %0d)",
               name,
               a,
               u_gbuf.mem[a],
               exp_gb[a],
               cmds[exp_gb_cmd[a]].tag
               ));
        end
        words_checked++;
      end
    end
    if (!partial) begin
      foreach (exp_gb[a]) begin
        if (!u_gbuf.wr_count.exists(a)) fail($sformatf("%s: gbuf word %0d never written", name, a));
      end
    end

    // Memory bytes
    foreach (u_mem.written[a]) begin
      if (!exp_mem.exists(a)) begin
        fail($sformatf("%s: byte outside the rows written at %h", name, a));
      end else begin
        if (u_mem.written[a] != 1)
          fail($sformatf("%s: byte %h written %0d times", name, a, u_mem.written[a]));
        if (u_mem.mem[a] !== exp_mem[a]) begin
          fail($sformatf("%s: byte %h = %h, expected %h", name, a, u_mem.mem[a], exp_mem[a]));
        end
        bytes_checked++;
      end
    end
    if (!partial) begin
      foreach (exp_mem[a]) begin
        if (!u_mem.written.exists(a)) fail($sformatf("%s: byte %h never written", name, a));
      end
    end

    // Error reports, one for each failed burst outside the fetch region
    begin
      err_rec_t log[$];
      foreach (u_mem.err_log[i]) begin
        if (u_mem.err_log[i].addr < FETCH_BASE) log.push_back(u_mem.err_log[i]);
      end
      foreach (err_seen[i]) begin
        int hit;
        int c;
        hit = -1;
        foreach (log[j]) begin
          if (hit < 0 && log[j].id == err_seen[i].id && log[j].addr == err_seen[i].addr &&
              log[j].resp == err_seen[i].resp) begin
            hit = j;
          end
        end
        if (hit < 0) begin
          fail($sformatf(
               "%s: error report id %0d addr %h resp %0d matches no failed burst",
               name,
               err_seen[i].id,
               err_seen[i].addr,
               err_seen[i].resp
               ));
        end else begin
          log.delete(hit);
          errs_matched++;
        end
        c = -1;
        foreach (cmds[j]) begin
          if (cmds[j].tag == err_seen[i].tag) c = j;
        end
        if (c < 0 || !addr_in_cmd(cmds[c], err_seen[i].addr)) begin
          fail($sformatf(
               "%s: error report at %h carries tag %0d of another command",
               name,
               err_seen[i].addr,
               err_seen[i].tag
               ));
        end
      end
      foreach (log[j]) begin
        fail($sformatf("%s: failed burst id %0d addr %h not reported", name, log[j].id, log[j].addr
             ));
      end
    end

    // Every burst retired once
    if (u_mem.ar_count != u_mem.r_done || u_mem.aw_count != u_mem.b_done) begin
      fail($sformatf(
           "%s: AR %0d/R %0d AW %0d/B %0d",
           name,
           u_mem.ar_count,
           u_mem.r_done,
           u_mem.aw_count,
           u_mem.b_done
           ));
    end
    foreach (cmds[i]) begin
      if (cmds[i].issued && !cmds[i].completed)
        fail($sformatf("%s: tag %0d never completed", name, cmds[i].tag));
      if (!partial && !cmds[i].issued)
        fail($sformatf("%s: tag %0d never issued", name, cmds[i].tag));
    end
    if (busy) fail($sformatf("%s: busy after all work", name));
    if (seq_check && (ar_rows.size() != 0 || aw_rows.size() != 0)) begin
      fail($sformatf(
           "%s: %0d load and %0d store rows not fully issued", name, ar_rows.size(), aw_rows.size()
           ));
    end
    if (u_mem.errors != 0 || u_gbuf.errors != 0) begin
      errors += u_mem.errors + u_gbuf.errors;
      $display("tb: %0d of 9 stop requests found writes outstanding", stops_with_writes);
      u_mem.errors  = 0;
      u_gbuf.errors = 0;
    end
  endtask

  // ==========================================================================
  // Settings
  // ==========================================================================
  task automatic set_random_traffic(int unsigned err_pct);
    u_mem.ar_ready_pct   = $urandom_range(100, 30);
    u_mem.aw_ready_pct   = $urandom_range(100, 30);
    u_mem.w_ready_pct    = $urandom_range(100, 30);
    u_mem.r_gap_pct      = $urandom_range(50);
    u_mem.b_gap_pct      = $urandom_range(50);
    u_mem.lat_min        = 1;
    u_mem.lat_max        = $urandom_range(60, 2);
    u_mem.interleave_pct = $urandom_range(80);
    u_mem.err_pct        = err_pct;
    u_mem.aw_block_pct   = chance(30) ? 2 : 0;
    u_gbuf.wr_ready_pct  = $urandom_range(100, 30);
    u_gbuf.rd_ready_pct  = $urandom_range(100, 30);
    u_gbuf.done_lat_max  = $urandom_range(8, 1);
    issue_pct            = $urandom_range(100, 20);
  endtask

  task automatic fill_batch(int unsigned n, int unsigned store_pct, int unsigned long_pct);
    int unsigned max_long;
    max_long = (GBUF_WORDS * WORD_BYTES / 4 < 9000) ? GBUF_WORDS * WORD_BYTES / 4 : 9000;
    for (int i = 0; i < n; i++) begin
      if (!new_cmd(chance(store_pct), chance(long_pct), max_long)) break;
    end
    prepare_batch();
    foreach (cmds[i]) issue_q.push_back(i);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    wait_cycles(2);
    repeat (4) begin
      @(posedge clk);
      if (arvalid || awvalid || wvalid || rready || bready || issue_ready || fetch_req_ready) begin
        fail("AXI valid or ready high, or a request taken, in reset");
      end
    end
    clear_batch();
    restart_rows();
    aw_taken   = 0;
    w_bursts   = 0;
    w_in_burst = 0;
    rst_n <= 1'b1;
    wait_cycles(2);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_random(int unsigned batches);
    for (int unsigned b = 0; b < batches; b++) begin
      clear_batch();
      set_random_traffic((b % 3 == 0) ? 5 : 0);
      fill_batch($urandom_range(10, 1), 40, 15);
      repeat ($urandom_range(3)) new_fetch();
      wait_done($sformatf("random batch %0d", b), 60000);
      check_batch($sformatf("random batch %0d", b), 0);
    end
  endtask

  task automatic test_perf();
    tcmd_t       c;
    int unsigned total;
    real         occupancy;
    clear_batch();
    u_mem.ar_ready_pct   = 100;
    u_mem.aw_ready_pct   = 100;
    u_mem.w_ready_pct    = 100;
    u_mem.r_gap_pct      = 0;
    u_mem.b_gap_pct      = 0;
    u_mem.lat_min        = 180;
    u_mem.lat_max        = 180;
    u_mem.interleave_pct = 0;
    u_mem.err_pct        = 0;
    u_mem.aw_block_pct   = 0;
    u_gbuf.wr_ready_pct  = 100;
    u_gbuf.rd_ready_pct  = 100;
    u_gbuf.done_lat_max  = 2;
    issue_pct            = 100;
    total = (GBUF_WORDS * WORD_BYTES < 65536) ? GBUF_WORDS * WORD_BYTES : 65536;
    c = '{default: 0};
    c.bytes = 4096;
    c.n1    = total / 4096;
    c.n2    = 1;
    c.s1    = 4096;
    c.g1    = 4096 / WORD_BYTES;
    c.sys   = 40'h12_3450_0000;
    c.gaddr = 0;
    cmds.push_back(c);
    prepare_batch();
    issue_q.push_back(0);
    u_mem.perf_clear();
    wait_done("performance load", 40000);
    occupancy = real'(u_mem.r_beats) / real'(u_mem.r_last_cycle - u_mem.r_first_cycle + 1);
    $display(
      "tb: performance: %0d bytes, %0d R beats in %0d cycles, R occupancy %0.3f, %0d reads outstanding at most",
      total, u_mem.r_beats, u_mem.r_last_cycle - u_mem.r_first_cycle + 1, occupancy,
      u_mem.max_rd_out);
    if (occupancy < 0.9) fail($sformatf("R occupancy %0.3f below 0.9", occupancy));
    if (u_mem.max_rd_out != AXI_MAX_RD)
      fail($sformatf("only %0d reads outstanding", u_mem.max_rd_out));
    check_batch("performance", 0);
  endtask

  task automatic test_abort();
    int unsigned n;
    clear_batch();
    set_random_traffic(0);
    u_mem.err_pct = 15;
    issue_pct     = 100;
    fill_batch(8, 50, 50);
    repeat (2) new_fetch();
    wait_cycles($urandom_range(400, 100));
    seq_check = 0;
    abort <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    abort_check = 1;
    issue_q.delete();
    issue_valid <= 1'b0;
    n = 0;
    while (1) begin
      bit open;
      open = 0;
      foreach (cmds[i]) begin
        if (cmds[i].issued && !cmds[i].completed) open = 1;
      end
      if (!open && u_mem.rd_out() == 0 && u_mem.wr_out() == 0 && fetch_q.size() == 0 &&
          fetch_exp.size() == 0 && !fetch_req.valid)
        break;
      @(posedge clk);
      if (++n > 60000) $fatal(1, "tb: abort did not drain");
    end
    wait_cycles(20);
    check_batch("abort", 1);
    abort_check = 0;
    abort      <= 1'b0;
    abort_done <= 1'b1;
    @(posedge clk);
    abort_done <= 1'b0;
    restart_rows();
    seq_check = 1;
    @(posedge clk);

    // A clean command after the abort starts the ID rotation again
    clear_batch();
    set_random_traffic(0);
    watch_first_ar = 1;
    fill_batch(3, 0, 0);
    wait_done("command after abort", 40000);
    if (first_ar_id != 0) fail($sformatf("first row after abort on ID %0d", first_ar_id));
    check_batch("after abort", 0);
  endtask

  // Stop requests at random points of a batch, each held until idle
  task automatic test_quiesce(int unsigned batches);
    for (int unsigned b = 0; b < batches; b++) begin
      clear_batch();
      set_random_traffic(0);
      fill_batch(10, 60, 10);
      repeat (3) new_fetch();
      repeat (3) begin
        int unsigned n;
        wait_cycles($urandom_range(150, 10));
        stop_req <= 1'b1;
        // The engine registers the stop request, so an AR or AW can still
        // start in the cycle after the first edge that samples it high.
        repeat (3) @(posedge clk);
        stop_check = 1;
        if (u_mem.wr_out() != 0) stops_with_writes++;
        n = 0;
        while (!idle) begin
          @(posedge clk);
          if (++n > 40000) $fatal(1, "tb: quiesce never reached idle");
        end
        if (u_mem.rd_out() != 0 || u_mem.wr_out() != 0 || u_mem.w_buf.size() != 0 ||
            u_mem.wr_q.size() != 0) begin
          fail("idle before every burst retired");
        end
        wait_cycles($urandom_range(60, 5));
        if (!idle) fail("idle dropped while stopped");
        stop_check = 0;
        stop_req <= 1'b0;
      end
      wait_done("quiesce", 60000);
      check_batch("quiesce", 0);
    end
  endtask

  // Command fetches with many failed bursts beside data traffic
  task automatic test_fetch_errors();
    clear_batch();
    set_random_traffic(30);
    fill_batch(4, 50, 0);
    repeat (12) new_fetch();
    wait_done("fetch errors", 60000);
    check_batch("fetch errors", 0);
  endtask

  task automatic test_reset();
    clear_batch();
    set_random_traffic(5);
    fill_batch(8, 50, 30);
    repeat (2) new_fetch();
    wait_cycles($urandom_range(600, 100));
    do_reset();
    clear_batch();
    set_random_traffic(0);
    watch_first_ar = 1;
    fill_batch(6, 50, 10);
    repeat (2) new_fetch();
    wait_done("after reset", 60000);
    if (first_ar_id != 0) fail($sformatf("first row after reset on ID %0d", first_ar_id));
    check_batch("after reset", 0);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors         = 0;
    cycle          = 0;
    words_checked  = 0;
    bytes_checked  = 0;
    errs_matched   = 0;
    cmds_done      = 0;
    fetch_beats    = 0;
    gb_ptr         = 0;
    issue_idx      = 0;
    row_seq        = 0;
    seq_check      = 1;
    bursts_checked = 0;
    rst_n          = 1'b0;
    abort          = 1'b0;
    abort_done     = 1'b0;
    stop_req       = 1'b0;
    issue_valid    = 1'b0;
    issue          = '0;
    fetch_req      = '0;
    watch_first_ar = 0;
    first_ar_id    = -1;
    stop_check     = 0;
    abort_check    = 0;
    stops_with_writes = 0;
    aw_taken       = 0;
    w_bursts       = 0;
    w_in_burst     = 0;
    store_ptr      = 40'h80_0000_0000;
    fetch_ptr      = FETCH_BASE;
    issue_pct      = 100;
    do_reset();

    test_random(30);
    test_perf();
    test_abort();
    test_quiesce(3);
    test_fetch_errors();
    test_reset();
    test_random(10);

    errors += u_mem.errors + u_gbuf.errors;
    $display("tb: %0d R beats interleaved with an open burst of another ID, %0d failed bursts with OKAY beats first",
             u_mem.r_interleaved, u_mem.r_err_mid);
    if (u_mem.r_interleaved == 0) fail("no R beat was interleaved");
    if (u_mem.r_err_mid == 0) fail("no read burst failed after its first beat");
    $display("tb: %0d of 9 stop requests found writes outstanding", stops_with_writes);
    $display(
      "tb: %0d commands, %0d bursts, %0d gbuf words, %0d memory bytes, %0d error reports, %0d fetch beats checked in %0d cycles",
      cmds_done, bursts_checked, words_checked, bytes_checked, errs_matched, fetch_beats, cycle);
    if (errors != 0) begin
      $fatal(1, "tb_dma FAIL: %0d errors", errors);
    end
    $display("PASS tb_dma, %0d-byte words", WORD_BYTES);
    $finish;
  end

endmodule
