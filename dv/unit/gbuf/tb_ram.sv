// ============================================================================
// tb_ram.sv  RAM wrapper sizes, flop and macro builds
// ============================================================================
module tb_ram;

  localparam int NUM_CASES = 11;

  logic                 clk;
  logic [NUM_CASES-1:0] done;
  int                   errors[NUM_CASES];
  int                   checks[NUM_CASES];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Flops up to 4,096 bits, macros above, with partial columns and rows
  tb_ram_case #(
    .WIDTH(256),
    .DEPTH(1024)
  ) u_gbuf_bank (
    .i_clk   (clk),
    .o_done  (done[0]),
    .o_errors(errors[0]),
    .o_checks(checks[0])
  );
  tb_ram_case #(
    .WIDTH(64),
    .DEPTH(1024)
  ) u_gbuf_small (
    .i_clk   (clk),
    .o_done  (done[1]),
    .o_errors(errors[1]),
    .o_checks(checks[1])
  );
  tb_ram_case #(
    .WIDTH(300),
    .DEPTH(300)
  ) u_odd_grid (
    .i_clk   (clk),
    .o_done  (done[2]),
    .o_errors(errors[2]),
    .o_checks(checks[2])
  );
  tb_ram_case #(
    .WIDTH(65),
    .DEPTH(64)
  ) u_over_flop (
    .i_clk   (clk),
    .o_done  (done[3]),
    .o_errors(errors[3]),
    .o_checks(checks[3])
  );
  tb_ram_case #(
    .WIDTH(64),
    .DEPTH(64)
  ) u_flop_max (
    .i_clk   (clk),
    .o_done  (done[4]),
    .o_errors(errors[4]),
    .o_checks(checks[4])
  );
  tb_ram_case #(
    .WIDTH(16),
    .DEPTH(16)
  ) u_flop_small (
    .i_clk   (clk),
    .o_done  (done[5]),
    .o_errors(errors[5]),
    .o_checks(checks[5])
  );
  tb_ram_case #(
    .WIDTH(1024),
    .DEPTH(32)
  ) u_acc_tile (
    .i_clk   (clk),
    .o_done  (done[6]),
    .o_errors(errors[6]),
    .o_checks(checks[6])
  );
  tb_ram_case #(
    .WIDTH(256),
    .DEPTH(32)
  ) u_acc_small (
    .i_clk   (clk),
    .o_done  (done[7]),
    .o_errors(errors[7]),
    .o_checks(checks[7])
  );
  tb_ram_case #(
    .WIDTH(100),
    .DEPTH(70)
  ) u_tall (
    .i_clk   (clk),
    .o_done  (done[8]),
    .o_errors(errors[8]),
    .o_checks(checks[8])
  );
  tb_ram_case #(
    .WIDTH(47),
    .DEPTH(100)
  ) u_narrow (
    .i_clk   (clk),
    .o_done  (done[9]),
    .o_errors(errors[9]),
    .o_checks(checks[9])
  );
  tb_ram_case #(
    .WIDTH(8),
    .DEPTH(2)
  ) u_tiny (
    .i_clk   (clk),
    .o_done  (done[10]),
    .o_errors(errors[10]),
    .o_checks(checks[10])
  );

  // ==========================================================================
  // Result
  // ==========================================================================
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
      $fatal(1, "tb_ram failed with %0d errors", total_errors);
    end
    $display("PASS tb_ram: %0d reads checked over %0d sizes", total_checks, NUM_CASES);
    $finish;
  end

endmodule
