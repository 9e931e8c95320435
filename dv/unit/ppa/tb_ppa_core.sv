// ============================================================================
// tb_ppa_core.sv  Core running POST and TMATMUL, gbuf results checked
// ============================================================================
// The gbuf model is behavioral, with queues updated in place.
/* verilator lint_off BLKSEQ */
// Status and lookup outputs of the core are left unread.
/* verilator lint_off UNUSEDSIGNAL */

module tb_ppa_core;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_lut_pkg::*;

  localparam int unsigned MAX_CMDS = 16;
  localparam int unsigned RD_PORTS = 3;
  localparam int unsigned PPA_PORT = 2;

  // ==========================================================================
  // Clock, reset and settings
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  string  case_dir;
  int     rd_ready_pct;
  int     max_grant_delay;
  int     wr_ready_pct;
  int     issue_gap_max;
  int     timeout_cycles;
  real    min_values;
  int     errors;
  longint cycle;

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "tb_ppa_core: +case=<directory> is required");
    end
    if (!$value$plusargs("rd_ready_pct=%d", rd_ready_pct)) rd_ready_pct = 75;
    if (!$value$plusargs("max_grant_delay=%d", max_grant_delay)) max_grant_delay = 3;
    if (!$value$plusargs("wr_ready_pct=%d", wr_ready_pct)) wr_ready_pct = 75;
    if (!$value$plusargs("issue_gap_max=%d", issue_gap_max)) issue_gap_max = 4;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 200000;
    if (!$value$plusargs("min_values=%f", min_values)) min_values = 0.0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                       issue_valid;
  core_issue_t                issue;
  logic                       issue_ready;
  gb_rd_req_t  [RD_PORTS-1:0] rd_req;
  logic        [RD_PORTS-1:0] rd_ready;
  gb_rd_rsp_t  [RD_PORTS-1:0] rd_rsp;
  gb_wr_req_t                 wr_req;
  logic                       wr_ready;
  logic                       wr_done;
  tag_event_t                 release_event;
  tag_event_t                 complete_event;
  logic                       busy;
  logic                       stall;
  logic                       ppa_busy;
  logic                       ppa_stall;
  logic                       red_cmd_valid;

  // The cases use no function, so the table engine is left out
  logic  [LUT_GROUPS-1:0] lut_req_valid;
  func_e                  lut_req_func;
  fi32_t [LUT_LANES-1:0]  lut_req_value;
  logic                   lut_want;
  logic                   lut_full;
  logic                   lut_post;
  logic                   load_valid;
  logic                   load_first;
  func_e                  load_func;
  word_t                  load_data;
  logic                   lut_busy;
  logic                   lut_stall;

  cpr_core dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_issue_valid  (issue_valid),
    .i_issue        (issue),
    .o_issue_ready  (issue_ready),
    .o_opa_rd_req   (rd_req[1:0]),
    .i_opa_rd_ready (rd_ready[1:0]),
    .i_opa_rd_rsp   (rd_rsp[1:0]),
    .o_ppa_rd_req   (rd_req[PPA_PORT]),
    .i_ppa_rd_ready (rd_ready[PPA_PORT]),
    .i_ppa_rd_rsp   (rd_rsp[PPA_PORT]),
    .o_ppa_wr_req   (wr_req),
    .i_ppa_wr_ready (wr_ready),
    .i_ppa_wr_done  (wr_done),
    .o_lut_req_valid(lut_req_valid),
    .i_lut_req_ready('1),
    .o_lut_req_func (lut_req_func),
    .o_lut_req_value(lut_req_value),
    .i_lut_rsp_valid('0),
    .i_lut_rsp_value('0),
    .i_lut_alone    (1'b1),
    .i_lut_block    (1'b0),
    .o_lut_want     (lut_want),
    .o_lut_full     (lut_full),
    .o_lut_post     (lut_post),
    .o_load_valid   (load_valid),
    .o_load_first   (load_first),
    .o_load_func    (load_func),
    .o_load_data    (load_data),
    .o_red_cmd_valid(red_cmd_valid),
    .i_red_cmd_ready(1'b0),
    .i_red_busy     (1'b0),
    .i_red_rd_req   ('0),
    .i_red_wr_req   ('0),
    .i_red_release  ('0),
    .i_red_complete ('0),
    .o_release      (release_event),
    .o_complete     (complete_event),
    .i_abort        (1'b0),
    .o_busy         (busy),
    .o_stall        (stall),
    .o_ppa_busy     (ppa_busy),
    .o_ppa_stall    (ppa_stall),
    .o_lut_busy     (lut_busy),
    .o_lut_stall    (lut_stall)
  );

  // ==========================================================================
  // Gbuf model
  // ==========================================================================
  // Read ports: random ready, a random grant delay, fixed latency after the
  // grant and in-order return per port
  word_t mem[GBUF_WORDS];

  typedef struct {
    gaddr_t addr;
    longint due;
  } rd_pending_t;

  rd_pending_t rd_queue  [RD_PORTS] [$];
  longint      last_grant[RD_PORTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < RD_PORTS; p++) begin
      if (!rst_n) begin
        rd_ready[p]     <= 1'b0;
        rd_rsp[p].valid <= 1'b0;
        last_grant[p] = 0;
        rd_queue[p].delete();
      end else begin
        rd_ready[p] <= ($urandom_range(99) < 32'(rd_ready_pct));
        if (rd_req[p].valid && rd_ready[p]) begin
          rd_pending_t pend;
          longint      grant;
          grant = cycle + longint'($urandom_range(max_grant_delay));
          if (grant <= last_grant[p]) begin
            grant = last_grant[p] + 1;
          end
          last_grant[p] = grant;
          pend.addr     = rd_req[p].addr;
          pend.due      = grant + longint'(GB_RD_LATENCY);
          rd_queue[p].push_back(pend);
        end
        if (rd_queue[p].size() != 0 && rd_queue[p][0].due <= cycle) begin
          rd_pending_t head;
          head = rd_queue[p].pop_front();
          rd_rsp[p].valid <= 1'b1;
          rd_rsp[p].data  <= mem[head.addr];
        end else begin
          rd_rsp[p].valid <= 1'b0;
          rd_rsp[p].data  <= 'x;
        end
      end
    end
  end

  // Write port: random ready, write at acceptance, done in order
  longint wr_done_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ready <= 1'b0;
      wr_done  <= 1'b0;
      wr_done_queue.delete();
    end else begin
      wr_ready <= ($urandom_range(99) < 32'(wr_ready_pct));
      if (wr_req.valid && wr_ready) begin
        mem[wr_req.addr] <= wr_req.data;
        wr_done_queue.push_back(cycle + longint'($urandom_range(1, 4)));
      end
      if (wr_done_queue.size() != 0 && wr_done_queue[0] <= cycle) begin
        void'(wr_done_queue.pop_front());
        wr_done <= 1'b1;
      end else begin
        wr_done <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Vector files
  // ==========================================================================
  cmd_raw_t cmds       [MAX_CMDS];
  int       num_cmds;
  gaddr_t   expect_addr[       $];
  word_t    expect_data[       $];

  function automatic bit skip_line(string line);
    return line.len() < 2 || line.substr(0, 1) == "//" || line.substr(0, 0) == "#";
  endfunction

  task automatic load_words(string path, bit to_memory);
    int           fd;
    string        line;
    logic  [31:0] addr;
    word_t        data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_ppa_core: cannot open %s", path);
    end
    while ($fgets(line, fd) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h %h", addr, data) != 2) begin
        $fatal(1, "tb_ppa_core: bad line in %s: %s", path, line);
      end
      if (addr >= GBUF_WORDS) begin
        $fatal(1, "tb_ppa_core: address %h beyond the gbuf in %s", addr, path);
      end
      if (to_memory) begin
        mem[gaddr_t'(addr)] = data;
      end else begin
        expect_addr.push_back(gaddr_t'(addr));
        expect_data.push_back(data);
      end
    end
    $fclose(fd);
  endtask

  task automatic load_cmds(string path);
    int       fd;
    string    line;
    cmd_raw_t raw;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_ppa_core: cannot open %s", path);
    end
    num_cmds = 0;
    while ($fgets(line, fd) != 0) begin
      if (skip_line(line)) continue;
      if (num_cmds == int'(MAX_CMDS)) begin
        $fatal(1, "tb_ppa_core: more than %0d commands in %s", MAX_CMDS, path);
      end
      if ($sscanf(line, "%h", raw) != 1) begin
        $fatal(1, "tb_ppa_core: bad line in %s: %s", path, line);
      end
      cmds[num_cmds] = raw;
      num_cmds++;
    end
    $fclose(fd);
    if (num_cmds == 0) begin
      $fatal(1, "tb_ppa_core: no commands in %s", path);
    end
  endtask

  // ==========================================================================
  // Tag events
  // ==========================================================================
  int released    [NUM_TAGS];
  int completed   [NUM_TAGS];
  int num_complete;

  always @(posedge clk) begin
    if (rst_n && release_event.valid) begin
      released[release_event.tag]++;
    end
    if (rst_n && complete_event.valid) begin
      completed[complete_event.tag]++;
      num_complete++;
    end
  end

  // ==========================================================================
  // PPA rate
  // ==========================================================================
  // Values a cycle taken by the PPA's input stage, from its first beat to
  // its last
  longint beats;
  longint first_beat;
  longint last_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats = 0;
    end else if (dut.u_ppa.u_in.accept) begin
      if (beats == 0) first_beat = cycle;
      last_beat = cycle;
      beats++;
    end
  end

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================
  initial begin
    longint start;
    int     num_accepted;
    errors       = 0;
    num_accepted = 0;
    num_complete = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      released[t]  = 0;
      completed[t] = 0;
    end
    for (int a = 0; a < GBUF_WORDS; a++) begin
      mem[a] = '0;
    end
    load_words({case_dir, "/gbuf.hex"}, 1'b1);
    load_words({case_dir, "/expect.hex"}, 1'b0);
    load_cmds({case_dir, "/cmd.hex"});
    if (expect_addr.size() == 0) begin
      $fatal(1, "tb_ppa_core: no expected words in %s", case_dir);
    end

    rst_n       = 1'b0;
    issue_valid = 1'b0;
    issue       = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Commands in order, with random gaps
    for (int n = 0; n < num_cmds; n++) begin
      int gap;
      gap = int'($urandom_range(issue_gap_max));
      if (gap != 0) begin
        issue_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      issue_valid <= 1'b1;
      issue.tag   <= tag_t'(n);
      issue.cmd   <= cmds[n];
      @(posedge clk);
      while (!(issue_ready && issue_valid)) @(posedge clk);
      num_accepted++;
    end
    issue_valid <= 1'b0;

    start = cycle;
    while (num_complete < num_accepted && cycle - start < longint'(timeout_cycles)) begin
      @(posedge clk);
    end
    if (num_complete < num_accepted) begin
      $display("ERROR tb_ppa_core: time-out, %0d of %0d commands complete", num_complete,
               num_accepted);
      errors++;
    end
    repeat (20) @(posedge clk);

    for (int n = 0; n < num_accepted; n++) begin
      if (released[n] != 1 || completed[n] != 1) begin
        $display("ERROR tb_ppa_core: tag %0d released %0d and completed %0d times", n,
                 released[n], completed[n]);
        errors++;
      end
    end
    for (int w = 0; w < expect_addr.size(); w++) begin
      if (mem[expect_addr[w]] !== expect_data[w]) begin
        if (errors < 40) begin
          $display("ERROR tb_ppa_core: word %h is %h, expected %h", expect_addr[w],
                   mem[expect_addr[w]], expect_data[w]);
        end
        errors++;
      end
    end
    if (busy || ppa_busy) begin
      $display("ERROR tb_ppa_core: core still busy at the end");
      errors++;
    end

    if (beats == 0) begin
      $display("ERROR tb_ppa_core: the PPA took no beat");
      errors++;
    end else begin
      real rate;
      rate = real'(beats * DRAIN_LANES) / real'(last_beat - first_beat + 1);
      $display("tb_ppa_core: %0d beats from cycle %0d to %0d, %0.3f values a cycle", beats,
               first_beat, last_beat, rate);
      if (rate < min_values) begin
        $display("ERROR tb_ppa_core: %0.3f values a cycle, at least %0.3f required", rate,
                 min_values);
        errors++;
      end
    end
    $display("tb_ppa_core: %s, %0d commands, %0d expected words, %0d errors, %0d cycles",
             case_dir, num_accepted, expect_addr.size(), errors, cycle);
    if (errors != 0) begin
      $fatal(1, "tb_ppa_core: FAILED");
    end
    $display("PASS tb_ppa_core %s", case_dir);
    $finish;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_red_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !red_cmd_valid);

  a_no_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req_valid == '0 && !load_valid);

endmodule
