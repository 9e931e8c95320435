// ============================================================================
// dma_axi_slave.sv  AXI4 slave memory model with rule checks
// ============================================================================

// Model code computes in int and longint and updates its own state with
// blocking assignments inside clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off PROCASSINIT */
module dma_axi_slave
  import cpr_pkg::*;
  import dma_tb_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  input  logic [AXI_ID_W-1:0]     i_awid,
  input  logic [AXI_ADDR_W-1:0]   i_awaddr,
  input  logic [7:0]              i_awlen,
  input  logic [2:0]              i_awsize,
  input  logic [1:0]              i_awburst,
  input  logic                    i_awlock,
  input  logic [3:0]              i_awcache,
  input  logic [2:0]              i_awprot,
  input  logic                    i_awvalid,
  output logic                    o_awready,
  input  logic [AXI_DATA_W-1:0]   i_wdata,
  input  logic [AXI_STRB_W-1:0]   i_wstrb,
  input  logic                    i_wlast,
  input  logic                    i_wvalid,
  output logic                    o_wready,
  output logic [AXI_ID_W-1:0]     o_bid,
  output logic [1:0]              o_bresp,
  output logic                    o_bvalid,
  input  logic                    i_bready,
  input  logic [AXI_ID_W-1:0]     i_arid,
  input  logic [AXI_ADDR_W-1:0]   i_araddr,
  input  logic [7:0]              i_arlen,
  input  logic [2:0]              i_arsize,
  input  logic [1:0]              i_arburst,
  input  logic                    i_arlock,
  input  logic [3:0]              i_arcache,
  input  logic [2:0]              i_arprot,
  input  logic                    i_arvalid,
  output logic                    o_arready,
  output logic [AXI_ID_W-1:0]     o_rid,
  output logic [AXI_DATA_W-1:0]   o_rdata,
  output logic [1:0]              o_rresp,
  output logic                    o_rlast,
  output logic                    o_rvalid,
  input  logic                    i_rready
);

  // ==========================================================================
  // Settings, changed by the testbench between phases
  // ==========================================================================
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct  = 70;
  int unsigned r_gap_pct    = 20;
  int unsigned b_gap_pct    = 30;
  int unsigned lat_min      = 2;
  int unsigned lat_max      = 40;
  int unsigned interleave_pct = 30;
  int unsigned err_pct      = 0;
  int unsigned aw_block_pct = 0;
  int unsigned aw_block_left = 0;

  // Results, read by the testbench
  int unsigned errors       = 0;
  logic [7:0]  mem     [sys_addr_t];
  int unsigned written [sys_addr_t];
  err_rec_t    err_log [$];
  bit [1:0]    fetch_resp [sys_addr_t];
  longint unsigned ar_count;
  longint unsigned r_done;
  longint unsigned aw_count;
  longint unsigned b_done;
  longint unsigned r_beats       = 0;
  longint unsigned r_first_cycle = 0;
  longint unsigned r_last_cycle  = 0;
  int unsigned max_rd_out = 0;
  int unsigned max_wr_out = 0;
  longint unsigned cycle;

  // R beats taken while another ID had a burst open with beats delivered,
  // and failed read bursts whose first error beat is not their first beat
  longint unsigned r_interleaved = 0;
  longint unsigned r_err_mid     = 0;

  typedef struct {
    sys_addr_t       addr;
    int unsigned     len;
    int unsigned     beat;
    bit [1:0]        resp;
    bit [31:0]       beat_resp;
    longint unsigned due;
  } burst_t;

  burst_t       rd_q [AXI_NUM_IDS][$];
  burst_t       wr_q [$];
  burst_t       b_q  [AXI_NUM_IDS][$];
  int unsigned  wr_q_id [$];

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  wbeat_t       w_buf [$];
  int           r_cur_id;

  function automatic logic [7:0] rd_byte(sys_addr_t addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return init_byte(addr);
  endfunction

  function automatic bit [1:0] pick_resp();
    if (err_pct != 0 && $urandom_range(99) < err_pct) begin
      return ($urandom_range(1) == 0) ? 2'b10 : 2'b11;
    end
    return 2'b00;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("axi slave: %s", msg);
  endfunction

  function automatic void clear_log();
    written.delete();
    err_log.delete();
  endfunction

  function automatic void perf_clear();
    r_beats       = 0;
    r_first_cycle = 0;
    r_last_cycle  = 0;
  endfunction

  function automatic int unsigned rd_out();
    return int'(ar_count - r_done);
  endfunction

  function automatic int unsigned wr_out();
    return int'(aw_count - b_done);
  endfunction

  // Address rules shared by AR and AW
  function automatic void check_addr(string ch, sys_addr_t addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst, logic lock, logic [3:0] cache,
                                     logic [2:0] prot);
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", ch, burst));
    if (size != 3'(WORD_OFS_W)) fail($sformatf("%s size %0d", ch, size));
    if (lock != 1'b0 || cache != 4'b0011 || prot != 3'b000) begin
      fail($sformatf("%s lock/cache/prot %0d/%0d/%0d", ch, lock, cache, prot));
    end
    if (len > 8'(AXI_MAX_BEATS - 1)) fail($sformatf("%s len %0d", ch, len));
    if (addr[WORD_OFS_W-1:0] != '0) fail($sformatf("%s unaligned address %h", ch, addr));
    if ((addr % PAGE_BYTES) + (longint'(len) + 1) * WORD_BYTES > PAGE_BYTES) begin
      fail($sformatf("%s crosses 4 KB: addr %h len %0d", ch, addr, len));
    end
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
      for (int i = 0; i < AXI_NUM_IDS; i++) begin
        rd_q[i].delete();
        b_q[i].delete();
      end
      wr_q.delete();
      wr_q_id.delete();
      w_buf.delete();
      r_cur_id = -1;
      ar_count = 0;
      r_done   = 0;
      aw_count = 0;
      b_done   = 0;
      cycle    = 0;
    end else begin
      cycle++;

      // Read address
      if (i_arvalid && o_arready) begin
        burst_t b;
        check_addr("AR", i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot);
        b.addr = i_araddr;
        b.len  = i_arlen;
        b.beat = 0;
        // A failed read burst has an error on one or more of its beats, and
        // the burst's report carries the first of them.
        b.resp      = pick_resp();
        b.beat_resp = '0;
        if (b.resp != 0) begin
          int unsigned first;
          first = $urandom_range(i_arlen);
          if (first != 0) r_err_mid++;
          for (int i = 0; i <= int'(i_arlen); i++) begin
            if (i == first) begin
              b.beat_resp[2*i+:2] = b.resp;
            end else if (i > first && chance(50)) begin
              b.beat_resp[2*i+:2] = ($urandom_range(1) == 0) ? 2'b10 : 2'b11;
            end
          end
        end
        b.due = cycle + $urandom_range(lat_max, lat_min);
        rd_q[i_arid].push_back(b);
        ar_count++;
        if (rd_out() > max_rd_out) max_rd_out = rd_out();
        if (rd_out() > AXI_MAX_RD) fail($sformatf("%0d reads outstanding", rd_out()));
        if (b.resp != 0) err_log.push_back('{0, i_arid, i_araddr, b.resp});
        if (i_araddr >= FETCH_BASE) begin
          for (int i = 0; i <= int'(i_arlen); i++) begin
            fetch_resp[i_araddr+sys_addr_t'(i*WORD_BYTES)] = b.beat_resp[2*i+:2];
          end
        end
      end
      o_arready <= chance(ar_ready_pct);

      // Write address
      if (i_awvalid && o_awready) begin
        burst_t b;
        check_addr("AW", i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot);
        b.addr = i_awaddr;
        b.len  = i_awlen;
        b.beat = 0;
        b.resp = pick_resp();
        b.due  = 0;
        b.beat_resp = '0;
        wr_q.push_back(b);
        wr_q_id.push_back(i_awid);
        aw_count++;
        if (wr_out() > max_wr_out) max_wr_out = wr_out();
        if (wr_out() > AXI_MAX_WR) fail($sformatf("%0d writes outstanding", wr_out()));
      end
      // Long AW stalls now and then, so that write data waits for its address
      if (aw_block_left != 0) begin
        aw_block_left--;
      end else if (aw_block_pct != 0 && chance(aw_block_pct)) begin
        aw_block_left = $urandom_range(80, 20);
      end
      o_awready <= (aw_block_left == 0) && chance(aw_ready_pct);

      // Write data, matched to write addresses in order
      if (i_wvalid && o_wready) begin
        w_buf.push_back('{i_wdata, i_wstrb, i_wlast});
      end
      o_wready <= chance(w_ready_pct);
      while (w_buf.size() != 0 && wr_q.size() != 0) begin
        wbeat_t    w;
        burst_t    b;
        sys_addr_t base;
        w    = w_buf.pop_front();
        b    = wr_q[0];
        base = b.addr + sys_addr_t'(b.beat * WORD_BYTES);
        for (int i = 0; i < WORD_BYTES; i++) begin
          if (w.strb[i]) begin
            mem[base+sys_addr_t'(i)] = w.data[8*i+:8];
            if (written.exists(base + sys_addr_t'(i))) begin
              written[base+sys_addr_t'(i)]++;
            end else begin
              written[base+sys_addr_t'(i)] = 1;
            end
          end
        end
        if (w.last != (b.beat == b.len)) begin
          fail($sformatf("WLAST %0d on beat %0d of %0d", w.last, b.beat, b.len + 1));
        end
        if (b.beat == b.len) begin
          int unsigned id;
          void'(wr_q.pop_front());
          id    = wr_q_id.pop_front();
          b.due = cycle + $urandom_range(lat_max / 2, 1);
          b_q[id].push_back(b);
          if (b.resp != 0) err_log.push_back('{1, id[1:0], b.addr, b.resp});
        end else begin
          wr_q[0].beat++;
        end
      end

      // Write response
      if (o_bvalid && i_bready) begin
        void'(b_q[o_bid].pop_front());
        b_done++;
        o_bvalid <= 1'b0;
      end
      if (!o_bvalid || i_bready) begin
        int cand[$];
        cand.delete();
        for (int i = 0; i < AXI_NUM_IDS; i++) begin
          if (b_q[i].size() != 0 && b_q[i][0].due <= cycle) cand.push_back(i);
        end
        if (cand.size() != 0 && !chance(b_gap_pct)) begin
          int id;
          id = cand[$urandom_range(cand.size()-1)];
          o_bvalid <= 1'b1;
          o_bid    <= AXI_ID_W'(id);
          o_bresp  <= b_q[id][0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // Read data, interleaved across IDs and in order within one
      if (o_rvalid && i_rready) begin
        for (int i = 0; i < AXI_NUM_IDS; i++) begin
          if (i != int'(o_rid) && rd_q[i].size() != 0 && rd_q[i][0].beat != 0) begin
            r_interleaved++;
            break;
          end
        end
        r_beats++;
        if (r_first_cycle == 0) r_first_cycle = cycle;
        r_last_cycle = cycle;
        if (o_rlast) begin
          void'(rd_q[o_rid].pop_front());
          r_done++;
          r_cur_id = -1;
        end else begin
          rd_q[o_rid][0].beat++;
        end
      end
      if (!o_rvalid || i_rready) begin
        int cand[$];
        int id;
        cand.delete();
        for (int i = 0; i < AXI_NUM_IDS; i++) begin
          if (rd_q[i].size() != 0 && rd_q[i][0].due <= cycle) cand.push_back(i);
        end
        if (cand.size() != 0 && !chance(r_gap_pct)) begin
          burst_t    b;
          sys_addr_t base;
          if (r_cur_id >= 0 && rd_q[r_cur_id].size() != 0 && !chance(interleave_pct)) begin
            id = r_cur_id;
          end else begin
            id = cand[$urandom_range(cand.size()-1)];
          end
          if (rd_q[id][0].due > cycle) id = cand[0];
          r_cur_id = id;
          b    = rd_q[id][0];
          base = b.addr + sys_addr_t'(b.beat * WORD_BYTES);
          o_rvalid <= 1'b1;
          o_rid    <= AXI_ID_W'(id);
          o_rresp  <= b.beat_resp[2*b.beat+:2];
          o_rlast  <= b.beat == b.len;
          for (int i = 0; i < WORD_BYTES; i++) begin
            o_rdata[8*i+:8] <= rd_byte(base + sys_addr_t'(i));
          end
        end else begin
          o_rvalid <= 1'b0;
        end
      end
    end
  end

endmodule
