// ============================================================================
// fakeram7_256x256.sv  Simulation model of the 256x256 SRAM macro
// ============================================================================
module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  logic [255:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read data is defined only in the cycle after a read. After a write or an
  // idle cycle the model drives unknowns, so that a consumer which relies on
  // held data fails in four-state simulation.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_x_ctrl :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));

endmodule
