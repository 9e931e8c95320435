// ============================================================================
// fakeregfile_32x46.sv  Simulation model of the 32x46 register file
// ============================================================================
module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 4:0] raddr_in,
  output logic [45:0] rdata_out,

  input logic        wclk,
  input logic        wen_in,
  input logic [ 4:0] waddr_in,
  input logic [45:0] wdata_in,
  input logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read and a write of one address in the same cycle return the old data.
  // Read data is defined only in the cycle after a read, as in the SRAM model.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_x_raddr :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));

  a_no_x_wctrl :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}));

endmodule
