// ============================================================================
// dma_rows_live_top.v  Reset first, then the row walker never outlives its slot
// ============================================================================
module dma_rows_live_top (
  input wire clk,
  input wire rst_n
);

  wire [6:0] bad;
  reg  first = 1'b1;

  dma_rows_live u_dut (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .o_bad  (bad)
  );

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
    else begin
      assert (!bad[0]);
      assert (!bad[1]);
      assert (!bad[2]);
      assert (!bad[3]);
      assert (!bad[4]);
      assert (!bad[5]);
      assert (!bad[6]);
    end
  end

endmodule
