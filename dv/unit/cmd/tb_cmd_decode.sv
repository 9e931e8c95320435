// ============================================================================
// tb_cmd_decode.sv  Decoder test against the reference checks
// ============================================================================

module tb_cmd_decode;

  import cpr_pkg::*;
  import cmd_ref_pkg::*;
  import cmd_gen_pkg::*;

  localparam int unsigned NUM_CMDS = 20000;
  localparam int unsigned META_W = 16;
  localparam int unsigned WATCHDOG = 40 * NUM_CMDS;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     in_valid;
  logic                     in_ready;
  cmd_t                     in_cmd;
  logic                     in_first;
  logic        [META_W-1:0] in_meta;
  logic                     out_valid;
  logic                     out_ready;
  cmd_t                     out_cmd;
  logic                     out_first;
  logic        [META_W-1:0] out_meta;
  logic                     out_malformed;
  logic                     out_unsupported;
  region_set_t              out_rd;
  region_set_t              out_wr;

  always #1 clk = ~clk;

  cpr_cmd_decode #(
    .META_W(META_W)
  ) dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_valid      (in_valid),
    .o_ready      (in_ready),
    .i_cmd        (in_cmd),
    .i_first      (in_first),
    .i_meta       (in_meta),
    .o_valid      (out_valid),
    .i_ready      (out_ready),
    .o_cmd        (out_cmd),
    .o_first      (out_first),
    .o_meta       (out_meta),
    .o_malformed  (out_malformed),
    .o_unsupported(out_unsupported),
    .o_rd_regions (out_rd),
    .o_wr_regions (out_wr)
  );

  // ==========================================================================
  // Expected results in order
  // ==========================================================================
  typedef struct {
    cmd_t     cmd;
    bit       first;
    verdict_t verdict;
  } expect_t;

  expect_t     expected   [$];
  int unsigned errors;
  int unsigned checked;
  int unsigned count_good [9];
  int unsigned count_bad  [9];
  int unsigned count_unsup[9];

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, what);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int unsigned sent;
    in_valid  = 1'b0;
    in_cmd    = '0;
    in_first  = 1'b0;
    in_meta   = '0;
    out_ready = 1'b0;
    errors    = 0;
    checked   = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    sent = 0;
    while (sent < NUM_CMDS) begin
      @(posedge clk);
      if (in_valid && in_ready) begin
        sent++;
        in_valid <= 1'b0;
      end
      if ((!in_valid || in_ready) && sent < NUM_CMDS && chance(80)) begin
        bit      first;
        cmd_t    c;
        expect_t e;
        c         = gen_any(first);
        e.cmd     = c;
        e.first   = first;
        e.verdict = check(c, first);
        expected.push_back(e);
        in_valid <= 1'b1;
        in_cmd   <= c;
        in_first <= first;
        in_meta  <= META_W'(sent + expected.size());
      end
    end
    in_valid <= 1'b0;
  end

  always @(posedge clk) begin
    out_ready <= chance(75);
  end

  // ==========================================================================
  // Checking
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      expect_t e;
      int      op;
      if (expected.size() == 0) begin
        fail("output without input");
      end else begin
        e  = expected.pop_front();
        op = int'(e.cmd[7:0]);
        if (op > 8) op = 0;
        if (out_cmd !== e.cmd) fail("command changed in the pipeline");
        if (out_first !== e.first) fail("first flag changed");
        if (out_malformed !== e.verdict.malformed) begin
          fail($sformatf(
               "op %0d malformed %0b expected %0b cmd %h",
               op,
               out_malformed,
               e.verdict.malformed,
               e.cmd
               ));
        end else if (out_unsupported !== e.verdict.unsupported) begin
          fail($sformatf(
               "op %0d unsupported %0b expected %0b cmd %h",
               op,
               out_unsupported,
               e.verdict.unsupported,
               e.cmd
               ));
        end else if (!e.verdict.malformed &&
                     (out_rd !== e.verdict.rd || out_wr !== e.verdict.wr)) begin
          fail($sformatf(
               "op %0d regions rd %h wr %h expected rd %h wr %h cmd %h",
               op,
               out_rd,
               out_wr,
               e.verdict.rd,
               e.verdict.wr,
               e.cmd
               ));
        end
        if (e.verdict.malformed) count_bad[op]++;
        else if (e.verdict.unsupported) count_unsup[op]++;
        else count_good[op]++;
        checked++;
      end
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  initial begin
    int unsigned cycles;
    cycles = 0;
    wait (rst_n);
    while (checked < NUM_CMDS && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) fail("watchdog: decoder stopped");
    // Every class must have been seen well formed and malformed
    for (int op = 0; op <= 8; op++) begin
      $display("op %0d: accepted %0d unsupported %0d malformed %0d", op, count_good[op],
               count_unsup[op], count_bad[op]);
      if (count_bad[op] == 0) fail($sformatf("op %0d never malformed", op));
      if (op != 0 && count_good[op] + count_unsup[op] == 0) begin
        fail($sformatf("op %0d never well formed", op));
      end
    end
    if (count_good[2] == 0 || count_good[3] == 0) fail("no accepted DMA or TMATMUL");
    if (errors == 0) begin
      $display("PASS tb_cmd_decode: %0d commands checked", checked);
      $finish;
    end else begin
      $display("FAIL tb_cmd_decode: %0d errors", errors);
      $fatal(1, "tb_cmd_decode failed");
    end
  end

endmodule
