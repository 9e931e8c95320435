// ============================================================================
// tb_red.sv  Unit testbench of the reduction unit on the gbuf
// ============================================================================

// Test code computes in int and updates its state with blocking assignments
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_red;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;

  // verilog_format: off
  localparam longint unsigned CYCLE_LIMIT = 2000000;
  localparam int LANES        = FI32_PER_WORD;
  localparam int RD_PORT      = GB_RD_CORE0 + 2;
  localparam int RD_STEP      = GB_RD_PER_CORE;
  localparam int WR_PORT      = GB_WR_CORE0;
  localparam int MAX_ERRORS   = 10;
  localparam int CMD_WORDS    = 65536;
  localparam int EVENT_WAIT   = 200000;
  // Cycles beyond one a word that a rate case may take: read latency and
  // the word and add pipelines
  localparam int RATE_SLACK   = 48;
  // Cycles from taking a row's block sum to taking its next one
  localparam int ADD_LOOP     = 11;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and devices
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  gb_rd_req_t [GB_RD_PORTS-1:0] rd_req;
  logic       [GB_RD_PORTS-1:0] rd_ready;
  gb_rd_rsp_t [GB_RD_PORTS-1:0] rd_rsp;
  gb_wr_req_t [GB_WR_PORTS-1:0] wr_req;
  logic       [GB_WR_PORTS-1:0] wr_ready;
  logic       [GB_WR_PORTS-1:0] wr_done;

  logic        [NUM_CORES-1:0] cmd_valid;
  core_issue_t [NUM_CORES-1:0] cmd;
  logic        [NUM_CORES-1:0] cmd_ready;
  tag_event_t  [NUM_CORES-1:0] release_ev;
  tag_event_t  [NUM_CORES-1:0] complete_ev;
  logic                        abort;
  logic        [NUM_CORES-1:0] busy;
  logic                        stall;
  logic        [NUM_CORES-1:0] core_rd_ready;
  gb_rd_rsp_t  [NUM_CORES-1:0] core_rd_rsp;
  logic        [NUM_CORES-1:0] core_wr_ready;
  logic        [NUM_CORES-1:0] core_wr_done;

  gb_rd_req_t tb_rd_req;
  gb_wr_req_t tb_wr_req;
  gb_rd_req_t dut_rd_req;
  gb_wr_req_t dut_wr_req;
  gb_rd_req_t noise_rd [GB_RD_PORTS];
  gb_wr_req_t noise_wr [GB_WR_PORTS];

  cpr_gbuf u_gbuf (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_rd_req  (rd_req),
    .o_rd_ready(rd_ready),
    .o_rd_rsp  (rd_rsp),
    .i_wr_req  (wr_req),
    .o_wr_ready(wr_ready),
    .o_wr_done (wr_done)
  );

  cpr_red u_dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cmd_valid(cmd_valid),
    .i_cmd      (cmd),
    .o_cmd_ready(cmd_ready),
    .i_abort    (abort),
    .o_rd_req   (dut_rd_req),
    .i_rd_ready (core_rd_ready),
    .i_rd_rsp   (core_rd_rsp),
    .o_wr_req   (dut_wr_req),
    .i_wr_ready (core_wr_ready),
    .i_wr_done  (core_wr_done),
    .o_release  (release_ev),
    .o_complete (complete_ev),
    .o_busy     (busy),
    .o_stall    (stall)
  );

  // The unit's requests reach the PPA ports of the core that it serves, as
  // the core's port multiplexer passes them. A core's PPA is idle while its
  // REDUCE waits or runs, so the PPA ports carry no noise.
  always_comb begin
    for (int p = 0; p < GB_RD_PORTS; p++) rd_req[p] = noise_rd[p];
    for (int p = 0; p < GB_WR_PORTS; p++) wr_req[p] = noise_wr[p];
    rd_req[GB_RD_DMA] = tb_rd_req;
    wr_req[GB_WR_DMA] = tb_wr_req;
    for (int c = 0; c < NUM_CORES; c++) begin
      rd_req[RD_PORT+RD_STEP*c] = busy[c] ? dut_rd_req : '0;
      wr_req[WR_PORT+c]         = busy[c] ? dut_wr_req : '0;
      core_rd_ready[c] = rd_ready[RD_PORT+RD_STEP*c];
      core_rd_rsp[c]   = rd_rsp[RD_PORT+RD_STEP*c];
      core_wr_ready[c] = wr_ready[WR_PORT+c];
      core_wr_done[c]  = wr_done[WR_PORT+c];
    end
  end

  // ==========================================================================
  // Test state
  // ==========================================================================
  word_t       image     [GBUF_WORDS];
  word_t       expect_w  [GBUF_WORDS];
  logic [31:0] cmd_words [CMD_WORDS];
  bit          is_out    [GBUF_WORDS];
  bit          may_keep  [GBUF_WORDS];
  int          writes_at [GBUF_WORDS];
  int          owner     [GBUF_WORDS];
  longint      cycle;
  int          errors;
  int          checks;
  int          noise_rate;
  int          noise_wr_top;
  int          running;
  int          events;
  int          tag_next;
  tag_t        pend_tag  [$];
  int          pend_cmd  [$];
  int          pend_core [$];
  int          slot_cmd  [NUM_CORES];
  int          served    [NUM_CORES];
  int          both_busy;

  function automatic void fail(string msg);
    errors++;
    $error("[cycle %0d] %s", cycle, msg);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
  end

  // ==========================================================================
  // Other ports: reads anywhere, writes of the image's own words
  // ==========================================================================
  // A write of the unchanged word below the vectors loads the banks without
  // changing what the channel reads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < GB_RD_PORTS; p++) noise_rd[p] <= '0;
      for (int p = 0; p < GB_WR_PORTS; p++) noise_wr[p] <= '0;
    end else begin
      for (int p = 0; p < GB_RD_PORTS; p++) begin
        if (!noise_rd[p].valid || rd_ready[p]) begin
          noise_rd[p].valid <= ($urandom_range(99, 0) < noise_rate);
          noise_rd[p].addr  <= gaddr_t'($urandom_range(GBUF_WORDS - 1, 0));
        end
      end
      for (int p = 0; p < GB_WR_PORTS; p++) begin
        if (!noise_wr[p].valid || wr_ready[p]) begin
          int a;
          a = $urandom_range(noise_wr_top - 1, 0);
          noise_wr[p].valid <= ($urandom_range(99, 0) < noise_rate);
          noise_wr[p].addr  <= gaddr_t'(a);
          noise_wr[p].data  <= image[a];
        end
      end
    end
  end

  // ==========================================================================
  // Event and write monitor
  // ==========================================================================
  // Every vector word that the channel writes must be the running
  // command's own word with its expected value, aborted or not.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (release_ev !== complete_ev) fail("release and completion differ");
      if (!$onehot0(busy)) fail("busy for two cores");
      for (int c = 0; c < NUM_CORES; c++) begin
        if (complete_ev[c].valid) begin
          if (pend_tag.size() == 0) begin
            fail("completion without a command");
          end else begin
            if (complete_ev[c].tag != pend_tag[0]) fail("completion out of order");
            if (pend_core[0] != c) fail($sformatf("completion of core %0d on core %0d",
                                                  pend_core[0], c));
            void'(pend_tag.pop_front());
            void'(pend_cmd.pop_front());
            void'(pend_core.pop_front());
            events++;
          end
        end
      end
      if (cmd_valid == '1 && NUM_CORES > 1) both_busy++;
      if (dut_wr_req.valid && (busy & core_wr_ready) != '0) begin
        int a;
        a = int'(dut_wr_req.addr);
        if (!is_out[a] || pend_cmd.size() == 0 || owner[a] != pend_cmd[0]) begin
          fail($sformatf("write to word %0d outside the running command's vector", a));
        end else if (dut_wr_req.data !== expect_w[a]) begin
          fail($sformatf("command %0d: vector word %0d is %h, expected %h", owner[a], a,
                         dut_wr_req.data, expect_w[a]));
        end
        if (pend_core.size() != 0 && !busy[pend_core[0]]) fail("write for an idle core");
        writes_at[a]++;
        checks++;
      end
      if (dut_rd_req.valid && busy == '0) fail("read request while idle");
      if (stall !== (dut_rd_req.valid && (busy & core_rd_ready) == '0)) fail("stall flag differs");
    end
  end

  // ==========================================================================
  // Front-door gbuf access through the DMA ports
  // ==========================================================================
  task automatic gb_write(input int addr, input word_t data);
    tb_wr_req.valid = 1'b1;
    tb_wr_req.addr  = gaddr_t'(addr);
    tb_wr_req.data  = data;
    do @(posedge clk); while (!wr_ready[GB_WR_DMA]);
    #0;
    tb_wr_req.valid = 1'b0;
  endtask

  task automatic gb_dump(output word_t dump[GBUF_WORDS]);
    int issued;
    int got;
    issued = 0;
    got    = 0;
    fork
      begin
        while (issued < GBUF_WORDS) begin
          tb_rd_req.valid = 1'b1;
          tb_rd_req.addr  = gaddr_t'(issued);
          @(posedge clk);
          if (rd_ready[GB_RD_DMA]) issued++;
          #0;
        end
        tb_rd_req.valid = 1'b0;
      end
      begin
        while (got < GBUF_WORDS) begin
          @(posedge clk);
          if (rd_rsp[GB_RD_DMA].valid) begin
            dump[got] = rd_rsp[GB_RD_DMA].data;
            got++;
          end
        end
      end
    join
  endtask

  // ==========================================================================
  // Commands
  // ==========================================================================
  // Each core has a command slot. A command waits in its slot until the
  // unit takes it, so that commands of both cores can wait at once.
  task automatic take_slot(input int c);
    do @(posedge clk); while (!cmd_ready[c]);
    pend_tag.push_back(cmd[c].tag);
    pend_cmd.push_back(slot_cmd[c]);
    pend_core.push_back(c);
    served[c]++;
    #0;
    cmd_valid[c] = 1'b0;
  endtask

  function automatic int core_of(logic [CMD_W-1:0] raw);
    return (NUM_CORES > 1) ? int'(raw[8]) : 0;
  endfunction

  task automatic issue(input logic [CMD_W-1:0] raw, input int index);
    int c;
    c = core_of(raw);
    while (cmd_valid[c]) @(posedge clk);
    #0;
    cmd_valid[c]  = 1'b1;
    cmd[c].tag    = tag_t'(tag_next);
    cmd[c].cmd    = raw;
    slot_cmd[c]   = index;
    tag_next      = (tag_next + 1) % NUM_TAGS;
    fork
      begin
        automatic int slot = c;
        take_slot(slot);
      end
    join_none
  endtask

  task automatic issue_wait(input logic [CMD_W-1:0] raw, input int index);
    issue(raw, index);
    while (cmd_valid[core_of(raw)]) @(posedge clk);
  endtask

  task automatic wait_events(input string what);
    int guard;
    guard = 0;
    while (pend_tag.size() != 0 || cmd_valid != '0) begin
      @(posedge clk);
      guard++;
      if (guard > EVENT_WAIT) begin
        fail($sformatf("%s: the channel does not complete", what));
        pend_tag.delete();
        pend_cmd.delete();
        pend_core.delete();
        return;
      end
    end
  endtask

  // Words that a command reads, and the cycles it needs at one word a
  // cycle, where a sum's tile takes at least the add loop
  function automatic int read_words(cmd_reduce_t c, bit cycles);
    int rows;
    int words;
    rows  = int'(c.rows);
    words = 0;
    for (int g = 0; g * BLOCK < rows; g++) begin
      int rg;
      int tile;
      rg   = (rows - g * BLOCK < BLOCK) ? rows - g * BLOCK : BLOCK;
      tile = c.in_fi32 ? 4 * rg : 1 + rg;
      if (cycles && c.kind != RED_MAX && tile < ADD_LOOP) tile = ADD_LOOP;
      words += int'(c.blocks) * tile;
    end
    // The row that completes a vector word of a sum comes at the earliest
    // ADD_LOOP cycles after the row that completed the previous one
    if (cycles && c.kind != RED_MAX && ADD_LOOP > LANES) begin
      words += ((rows + LANES - 1) / LANES - 1) * (ADD_LOOP - LANES);
    end
    return words;
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================
  // Each part has its own gbuf image and command file: the MXINT8 and FI32
  // part, then the MXFP8 part
  localparam int PARTS = 2;
  localparam string PART_SUFFIX [PARTS] = '{"", "_fp8"};

  initial begin
    string       dir;
    int          pos;
    int          count;
    int          total;
    int          aborts;
    int          rate_cases;
    int          narrow_bad;
    word_t       dump [GBUF_WORDS];
    logic [CMD_W-1:0] raws [$];
    int          flags [$];
    int          delays [$];

    rst_n        = 1'b0;
    cycle        = 0;
    errors       = 0;
    checks       = 0;
    total        = 0;
    noise_rate   = 0;
    noise_wr_top = 1;
    tag_next     = 0;
    aborts       = 0;
    rate_cases   = 0;
    cmd_valid    = '0;
    cmd          = '0;
    both_busy    = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      slot_cmd[c] = -1;
      served[c]   = 0;
    end
    abort        = 1'b0;
    tb_rd_req    = '0;
    tb_wr_req    = '0;

    if (!$value$plusargs("case=%s", dir)) $fatal(1, "+case=<directory> is missing");

    // The narrow E4M3 conversion of a maximum against the package's own, over
    // every code and block exponent
    narrow_bad = 0;
    for (int code = 0; code < 256; code++) begin
      for (int x = -128; x < 128; x++) begin
        if (cpr_red_pkg::e4m3_fi32_at(8'(code), cpr_red_pkg::e4m3_exp(8'(code), bexp_t'(x))) !==
            e4m3_to_fi32(8'(code), bexp_t'(x))) begin
          narrow_bad++;
        end
      end
    end
    if (narrow_bad != 0) fail($sformatf("%0d E4M3 conversions of a maximum differ", narrow_bad));

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int part = 0; part < PARTS; part++) begin
      string suffix;
      int    part_aborts;
      int    part_rates;
      suffix      = PART_SUFFIX[part];
      part_aborts = aborts;
      part_rates  = rate_cases;
      $readmemh($sformatf("%s/mem_%0d%s.hex", dir, BLOCK, suffix), image);
      for (int a = 0; a < GBUF_WORDS; a++) begin
        if ($isunknown(image[a])) $fatal(1, "gbuf image%s word %0d is missing", suffix, a);
        expect_w[a]  = image[a];
        is_out[a]    = 0;
        may_keep[a]  = 0;
        writes_at[a] = 0;
        owner[a]     = -1;
      end
      for (int i = 0; i < CMD_WORDS; i++) cmd_words[i] = 'x;
      $readmemh($sformatf("%s/cmds_%0d%s.hex", dir, BLOCK, suffix), cmd_words);

      // Commands and expected vector words
      raws.delete();
      flags.delete();
      delays.delete();
      events       = 0;
      count        = int'(cmd_words[0]);
      pos          = 1;
      noise_wr_top = GBUF_WORDS;
      for (int n = 0; n < count; n++) begin
        logic [CMD_W-1:0] raw;
        int               words;
        for (int d = 0; d < 16; d++) raw[32*d+:32] = cmd_words[pos+d];
        pos += 16;
        raws.push_back(raw);
        flags.push_back(int'(cmd_words[pos]));
        delays.push_back(int'(cmd_words[pos+1]));
        words = int'(cmd_words[pos+2]);
        pos += 3;
        for (int w = 0; w < words; w++) begin
          int a;
          a = int'(cmd_words[pos]);
          if ($isunknown(cmd_words[pos+LANES])) $fatal(1, "command file%s ends early", suffix);
          for (int l = 0; l < LANES; l++) expect_w[a][32*l+:32] = cmd_words[pos+1+l];
          if (is_out[a]) $fatal(1, "two commands write word %0d", a);
          is_out[a]   = 1;
          may_keep[a] = flags[n][0];
          owner[a]    = n;
          if (a < noise_wr_top) noise_wr_top = a;
          pos += 1 + LANES;
        end
      end

      for (int a = 0; a < GBUF_WORDS; a++) gb_write(a, image[a]);
      $display("tb_red: image%s loaded, %0d commands at BLOCK = %0d", suffix, count, BLOCK);
      noise_rate = 30;

      for (int n = 0; n < count; n++) begin
        cmd_reduce_t c;
        int          gap;
        c   = cmd_reduce_t'(raws[n]);
        gap = flags[n] >> 16;
        if (flags[n][2:0] != 0) wait_events($sformatf("before command %0d", n));
        repeat (gap) @(posedge clk);

        if (flags[n][2]) begin
          // Rate of two commands of different cores given together: the unit
          // runs them one after the other, so they share one word a cycle
          longint start;
          longint took;
          int     words;
          cmd_reduce_t d;
          d = cmd_reduce_t'(raws[n+1]);
          if (core_of(raws[n]) == core_of(raws[n+1])) $fatal(1, "paired rate case on one core");
          noise_rate = 0;
          repeat (4) @(posedge clk);
          issue(raws[n], n);
          issue(raws[n+1], n + 1);
          start = cycle;
          wait_events($sformatf("paired rate commands %0d and %0d", n, n + 1));
          took  = cycle - start;
          words = read_words(c, 0) + read_words(d, 0);
          $display("tb_red: commands %0d and %0d read %0d words in %0d cycles", n, n + 1, words,
                   took);
          if (took > longint'(read_words(c, 1) + read_words(d, 1) + 2 * RATE_SLACK)) begin
            fail($sformatf("commands %0d and %0d: %0d cycles for %0d words", n, n + 1, took,
                           words));
          end
          rate_cases++;
          noise_rate = 30;
          n++;
        end else if (flags[n][1]) begin
          // Rate: no other traffic, one word a cycle but for the fixed latencies
          longint start;
          longint took;
          int     words;
          noise_rate = 0;
          repeat (4) @(posedge clk);
          issue_wait(raws[n], n);
          start = cycle;
          wait_events($sformatf("rate command %0d", n));
          took  = cycle - start;
          words = read_words(c, 0);
          $display("tb_red: command %0d%s reads %0d words in %0d cycles", n, suffix, words, took);
          if (took > longint'(read_words(c, 1) + RATE_SLACK)) begin
            fail($sformatf("command %0d: %0d cycles for %0d words", n, took, words));
          end
          rate_cases++;
          noise_rate = 30;
        end else if (flags[n][0]) begin
          issue_wait(raws[n], n);
          repeat (delays[n]) @(posedge clk);
          #0;
          abort = 1'b1;
          wait_events($sformatf("aborted command %0d", n));
          @(posedge clk);
          if (busy != '0) fail("busy after the aborted command's event");
          #0;
          abort = 1'b0;
          aborts++;
        end else begin
          issue(raws[n], n);
        end
      end
      wait_events("last command");
      repeat (20) @(posedge clk);
      if (busy != '0) fail("busy after the last event");
      if (events != count) fail($sformatf("%0d events for %0d commands", events, count));

      // Final image. The noise writers stop before the dump, so that the next
      // part's image is loaded with no old word in flight.
      noise_rate = 0;
      repeat (10) @(posedge clk);
      gb_dump(dump);
      for (int a = 0; a < GBUF_WORDS; a++) begin
        if (dump[a] !== expect_w[a] && !(may_keep[a] && dump[a] === image[a])) begin
          fail($sformatf("final word %0d%s is %h, expected %h", a, suffix, dump[a],
                         expect_w[a]));
        end
        if (is_out[a] && !may_keep[a] && writes_at[a] != 1) begin
          fail($sformatf("vector word %0d written %0d times", a, writes_at[a]));
        end
        if (is_out[a] && may_keep[a] && writes_at[a] > 1) begin
          fail($sformatf("vector word %0d of an aborted command written %0d times", a,
                         writes_at[a]));
        end
      end
      if (aborts == part_aborts || rate_cases == part_rates) begin
        fail($sformatf("the command file%s has no abort or rate case", suffix));
      end
      total += count;
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      if (served[c] == 0) fail($sformatf("no command of core %0d", c));
    end
    if (NUM_CORES > 1 && both_busy == 0) fail("the cores never waited at once");
    if (errors == 0) begin
      $display("PASS tb_red: %0d commands, %0d vector words checked, %0d aborted, %0d cycles with both cores waiting",
               total, checks, aborts, both_busy);
    end else begin
      $display("FAIL tb_red: %0d errors", errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
