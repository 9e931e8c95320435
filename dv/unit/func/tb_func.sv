// ============================================================================
// tb_func.sv  Cores sharing the table engine, with a gbuf model
// ============================================================================
// The gbuf model and the checkers are behavioral, with queues and counters
// updated in place.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_func;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_lut_pkg::*;

  localparam int unsigned MAX_CMDS = 32;
  localparam int unsigned RD_PORTS = 3 * NUM_CORES;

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
  int     loads;
  real    min_rate [NUM_CORES];
  real    max_rate [NUM_CORES];
  int     errors;
  longint cycle;

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "tb_func: +case=<directory> is required");
    end
    if (!$value$plusargs("rd_ready_pct=%d", rd_ready_pct)) rd_ready_pct = 75;
    if (!$value$plusargs("max_grant_delay=%d", max_grant_delay)) max_grant_delay = 3;
    if (!$value$plusargs("wr_ready_pct=%d", wr_ready_pct)) wr_ready_pct = 75;
    if (!$value$plusargs("issue_gap_max=%d", issue_gap_max)) issue_gap_max = 4;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 100000;
    if (!$value$plusargs("loads=%d", loads)) begin
      $fatal(1, "tb_func: +loads=<table loads ahead of the other commands> is required");
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      string name;
      name = $sformatf("min_rate%0d=%%f", c);
      if (!$value$plusargs(name, min_rate[c])) min_rate[c] = 0.0;
      name = $sformatf("max_rate%0d=%%f", c);
      if (!$value$plusargs(name, max_rate[c])) max_rate[c] = 1.0e9;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // ==========================================================================
  // Cores and the table engine, wired as in the top level
  // ==========================================================================
  logic                       issue_valid   [NUM_CORES];
  core_issue_t                issue         [NUM_CORES];
  logic                       issue_ready   [NUM_CORES];
  gb_rd_req_t  [RD_PORTS-1:0] rd_req;
  logic        [RD_PORTS-1:0] rd_ready;
  gb_rd_rsp_t  [RD_PORTS-1:0] rd_rsp;
  gb_wr_req_t                 wr_req        [NUM_CORES];
  logic                       wr_ready      [NUM_CORES];
  logic                       wr_done       [NUM_CORES];
  tag_event_t                 release_event [NUM_CORES];
  tag_event_t                 complete_event[NUM_CORES];
  logic                       busy          [NUM_CORES];
  logic                       stall         [NUM_CORES];
  logic                       ppa_busy      [NUM_CORES];
  logic                       ppa_stall     [NUM_CORES];
  logic                       red_cmd_valid [NUM_CORES];
  logic        [NUM_CORES-1:0] lut_busy;
  logic        [NUM_CORES-1:0] lut_stall;

  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] lut_req_valid;
  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] lut_req_ready;
  func_e [LUT_PORTS-1:0]                 lut_req_func;
  fi32_t [LUT_PORTS-1:0][LUT_LANES-1:0]  lut_req_value;
  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] lut_rsp_valid;
  fi32_t [LUT_LANES-1:0]                 lut_rsp_value;
  logic  [NUM_CORES-1:0]                 lut_want;
  logic  [NUM_CORES-1:0]                 lut_full;
  logic  [NUM_CORES-1:0]                 lut_post;
  logic  [NUM_CORES-1:0]                 lut_alone;
  logic  [NUM_CORES-1:0]                 lut_block;
  logic  [NUM_CORES-1:0]                 load_valid;
  logic  [NUM_CORES-1:0]                 load_first;
  func_e [NUM_CORES-1:0]                 load_func;
  word_t [NUM_CORES-1:0]                 load_data;

  cpr_lut u_lut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_load_valid(load_valid[0]),
    .i_load_first(load_first[0]),
    .i_load_func (load_func[0]),
    .i_load_data (load_data[0]),
    .i_req_valid (lut_req_valid),
    .o_req_ready (lut_req_ready),
    .i_req_func  (lut_req_func),
    .i_req_value (lut_req_value),
    .o_rsp_valid (lut_rsp_valid),
    .o_rsp_value (lut_rsp_value)
  );

  cpr_ppa_share u_share (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_want (lut_want),
    .i_full (lut_full),
    .i_post (lut_post),
    .o_alone(lut_alone),
    .o_block(lut_block)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    cpr_core u_core (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_issue_valid  (issue_valid[c]),
      .i_issue        (issue[c]),
      .o_issue_ready  (issue_ready[c]),
      .o_opa_rd_req   (rd_req[3*c+1:3*c]),
      .i_opa_rd_ready (rd_ready[3*c+1:3*c]),
      .i_opa_rd_rsp   (rd_rsp[3*c+1:3*c]),
      .o_ppa_rd_req   (rd_req[3*c+2]),
      .i_ppa_rd_ready (rd_ready[3*c+2]),
      .i_ppa_rd_rsp   (rd_rsp[3*c+2]),
      .o_ppa_wr_req   (wr_req[c]),
      .i_ppa_wr_ready (wr_ready[c]),
      .i_ppa_wr_done  (wr_done[c]),
      .o_lut_req_valid(lut_req_valid[c]),
      .i_lut_req_ready(lut_req_ready[c]),
      .o_lut_req_func (lut_req_func[c]),
      .o_lut_req_value(lut_req_value[c]),
      .i_lut_rsp_valid(lut_rsp_valid[c]),
      .i_lut_rsp_value(lut_rsp_value),
      .i_lut_alone    (lut_alone[c]),
      .i_lut_block    (lut_block[c]),
      .o_lut_want     (lut_want[c]),
      .o_lut_full     (lut_full[c]),
      .o_lut_post     (lut_post[c]),
      .o_load_valid   (load_valid[c]),
      .o_load_first   (load_first[c]),
      .o_load_func    (load_func[c]),
      .o_load_data    (load_data[c]),
      .o_red_cmd_valid(red_cmd_valid[c]),
      .i_red_cmd_ready(1'b0),
      .i_red_busy     (1'b0),
      .i_red_rd_req   ('0),
      .i_red_wr_req   ('0),
      .i_red_release  ('0),
      .i_red_complete ('0),
      .o_release      (release_event[c]),
      .o_complete     (complete_event[c]),
      .i_abort        (1'b0),
      .o_busy         (busy[c]),
      .o_stall        (stall[c]),
      .o_ppa_busy     (ppa_busy[c]),
      .o_ppa_stall    (ppa_stall[c]),
      .o_lut_busy     (lut_busy[c]),
      .o_lut_stall    (lut_stall[c])
    );
  end

  // ==========================================================================
  // Gbuf model
  // ==========================================================================
  word_t mem[GBUF_WORDS];

  typedef struct {
    gaddr_t addr;
    longint due;
  } rd_pending_t;

  rd_pending_t rd_queue  [RD_PORTS] [$];
  longint      last_grant[RD_PORTS];

  // Read ports: random ready, a random grant delay, fixed latency after
  // the grant and in-order return per port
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

  // Write ports: random ready, write at acceptance, done in order
  longint wr_done_queue[NUM_CORES][$];

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n) begin
        wr_ready[c] <= 1'b0;
        wr_done[c]  <= 1'b0;
        wr_done_queue[c].delete();
      end else begin
        wr_ready[c] <= ($urandom_range(99) < 32'(wr_ready_pct));
        if (wr_req[c].valid && wr_ready[c]) begin
          mem[wr_req[c].addr] <= wr_req[c].data;
          wr_done_queue[c].push_back(cycle + longint'($urandom_range(1, 4)));
        end
        if (wr_done_queue[c].size() != 0 && wr_done_queue[c][0] <= cycle) begin
          void'(wr_done_queue[c].pop_front());
          wr_done[c] <= 1'b1;
        end else begin
          wr_done[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Vector files
  // ==========================================================================
  cmd_raw_t cmds       [MAX_CMDS];
  int       cmd_core   [MAX_CMDS];
  int       num_cmds;
  gaddr_t   expect_addr[$];
  word_t    expect_data[$];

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
      $fatal(1, "tb_func: cannot open %s", path);
    end
    while ($fgets(line, fd) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h %h", addr, data) != 2) begin
        $fatal(1, "tb_func: bad line in %s: %s", path, line);
      end
      if (addr >= GBUF_WORDS) begin
        $fatal(1, "tb_func: address %h beyond the gbuf in %s", addr, path);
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
    int       unit;
    cmd_raw_t raw;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_func: cannot open %s", path);
    end
    num_cmds = 0;
    while ($fgets(line, fd) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%d %h", unit, raw) != 2 || unit >= NUM_CORES) begin
        $fatal(1, "tb_func: bad line in %s: %s", path, line);
      end
      cmds[num_cmds]     = raw;
      cmd_core[num_cmds] = unit;
      num_cmds++;
    end
    $fclose(fd);
    if (num_cmds == 0 || num_cmds > NUM_TAGS) begin
      $fatal(1, "tb_func: 1 to %0d commands a case, %0d in %s", NUM_TAGS, num_cmds, path);
    end
  endtask

  // ==========================================================================
  // Tag events
  // ==========================================================================
  int released [NUM_TAGS];
  int completed[NUM_TAGS];
  int num_complete;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (release_event[c].valid) begin
          released[release_event[c].tag]++;
        end
        if (complete_event[c].valid) begin
          completed[complete_event[c].tag]++;
          num_complete++;
        end
      end
    end
  end

  // ==========================================================================
  // Rates: beats taken by each PPA
  // ==========================================================================
  longint beats      [NUM_CORES];
  longint first_beat [NUM_CORES];
  longint last_beat  [NUM_CORES];
  longint stall_count;
  longint busy_count;
  logic   [NUM_CORES-1:0] beat_accept;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_probe
    assign beat_accept[c] = g_core[c].u_core.u_ppa.accept;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        beats[c]      = 0;
        first_beat[c] = -1;
        last_beat[c]  = -1;
      end
      stall_count = 0;
      busy_count  = 0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (beat_accept[c]) begin
          beats[c]++;
          if (first_beat[c] < 0) first_beat[c] = cycle;
          last_beat[c] = cycle;
        end
      end
      stall_count += longint'(|lut_stall);
      busy_count  += longint'(|lut_busy);
    end
  end

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================
  // Each core takes its commands in file order. The commands after the
  // table loads wait until the loads have completed, as the scoreboard's
  // table region would make them.
  task automatic issue_core(int c);
    for (int n = 0; n < num_cmds; n++) begin
      int gap;
      if (cmd_core[n] != c) continue;
      if (n >= loads) begin
        while (num_complete < loads) @(posedge clk);
      end
      gap = int'($urandom_range(issue_gap_max));
      if (gap != 0) begin
        issue_valid[c] <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      issue_valid[c] <= 1'b1;
      issue[c].tag   <= tag_t'(n);
      issue[c].cmd   <= cmds[n];
      @(posedge clk);
      while (!(issue_ready[c] && issue_valid[c])) @(posedge clk);
      if (n + 1 == loads) begin
        issue_valid[c] <= 1'b0;
        while (num_complete < loads) @(posedge clk);
      end
    end
    issue_valid[c] <= 1'b0;
  endtask

  initial begin
    longint start;
    errors       = 0;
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

    rst_n = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      issue_valid[c] = 1'b0;
      issue[c]       = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int c = 0; c < NUM_CORES; c++) begin
      fork
        automatic int core_index = c;
        issue_core(core_index);
      join_none
    end

    start = cycle;
    while (num_complete < num_cmds && cycle - start < longint'(timeout_cycles)) begin
      @(posedge clk);
    end
    if (num_complete < num_cmds) begin
      $display("ERROR tb_func: time-out, %0d of %0d commands complete", num_complete, num_cmds);
      errors++;
    end
    repeat (20) @(posedge clk);

    for (int n = 0; n < num_cmds; n++) begin
      if (released[n] != 1 || completed[n] != 1) begin
        $display("ERROR tb_func: tag %0d released %0d and completed %0d times", n, released[n],
                 completed[n]);
        errors++;
      end
    end
    for (int w = 0; w < expect_addr.size(); w++) begin
      if (mem[expect_addr[w]] !== expect_data[w]) begin
        if (errors < 40) begin
          $display("ERROR tb_func: word %h is %h, expected %h", expect_addr[w],
                   mem[expect_addr[w]], expect_data[w]);
        end
        errors++;
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      real rate;
      if (busy[c] || ppa_busy[c] || lut_busy[c]) begin
        $display("ERROR tb_func: core %0d still busy at the end", c);
        errors++;
      end
      if (beats[c] == 0) begin
        rate = 0.0;
      end else begin
        rate = real'(beats[c] * DRAIN_LANES) / real'(last_beat[c] - first_beat[c] + 1);
      end
      $display("tb_func: core %0d beats %0d, cycles %0d to %0d, %0.2f values a cycle",
               c, beats[c], first_beat[c], last_beat[c], rate);
      if (rate < min_rate[c] || rate > max_rate[c]) begin
        $display("ERROR tb_func: core %0d rate %0.2f outside %0.2f to %0.2f", c, rate,
                 min_rate[c], max_rate[c]);
        errors++;
      end
    end
    $display("tb_func: table engine busy %0d cycles, stalled %0d, %0d expected words, %0d errors",
             busy_count, stall_count, expect_addr.size(), errors);
    if (errors != 0) begin
      $fatal(1, "tb_func: FAILED");
    end
    $display("PASS tb_func %s", case_dir);
    $finish;
  end

  // The cases hold no REDUCE, so no core hands one to the reduction unit
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_red_idle
    a_red_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !red_cmd_valid[c]);
  end

  // A PPA waits for the engine only while it is in use or the other PPA
  // wants it
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_stall_check
    a_lut_stall_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      lut_stall[c] |-> |lut_busy || |(lut_want & ~(NUM_CORES'(1) << c)));
  end

  // A core that has not yet been offered a command shows no activity and
  // reads nothing. This ends a case at once when a unit starts out of reset,
  // long before the time-out.
  logic [NUM_CORES-1:0] offered_r;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n) begin
        offered_r[c] <= 1'b0;
      end else if (issue_valid[c]) begin
        offered_r[c] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_quiet
    a_quiet_before_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
      !offered_r[c] && !issue_valid[c] |->
        !busy[c] && !ppa_busy[c] && !lut_busy[c] && !load_valid[c] &&
        !rd_req[3*c].valid && !rd_req[3*c+1].valid && !rd_req[3*c+2].valid);
  end

endmodule
