// ============================================================================
// tb_fifo.sv  cpr_fifo at several depths
// ============================================================================
module tb_fifo;

  localparam int NUM_CASES = 4;

  logic                 clk;
  logic [NUM_CASES-1:0] done;
  int                   errors[NUM_CASES];
  int                   checks[NUM_CASES];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tb_fifo_case #(
    .WIDTH(16),
    .DEPTH(1)
  ) u_depth1 (
    .i_clk   (clk),
    .o_done  (done[0]),
    .o_errors(errors[0]),
    .o_checks(checks[0])
  );
  tb_fifo_case #(
    .WIDTH(16),
    .DEPTH(2)
  ) u_depth2 (
    .i_clk   (clk),
    .o_done  (done[1]),
    .o_errors(errors[1]),
    .o_checks(checks[1])
  );
  tb_fifo_case #(
    .WIDTH(16),
    .DEPTH(3)
  ) u_depth3 (
    .i_clk   (clk),
    .o_done  (done[2]),
    .o_errors(errors[2]),
    .o_checks(checks[2])
  );
  tb_fifo_case #(
    .WIDTH(16),
    .DEPTH(8)
  ) u_depth8 (
    .i_clk   (clk),
    .o_done  (done[3]),
    .o_errors(errors[3]),
    .o_checks(checks[3])
  );

  initial begin
    int total_errors;
    int total_checks;
    fork
      begin
        wait (done == '1);
      end
      begin
        repeat (100000) @(posedge clk);
        $fatal(1, "watchdog");
      end
    join_any
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < NUM_CASES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      if (checks[i] < 1000) begin
        total_errors++;
        $error("case %0d made only %0d checks", i, checks[i]);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "tb_fifo failed with %0d errors", total_errors);
    end
    $display("PASS tb_fifo: %0d pops checked over %0d depths", total_checks, NUM_CASES);
    $finish;
  end

endmodule
