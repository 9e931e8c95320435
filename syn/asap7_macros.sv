// ============================================================================
// asap7_macros.sv  Port declarations of the ASAP7 memory macros
// ============================================================================
// Black boxes for elaboration and synthesis. The simulation models are in
// dv/macro.

module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [7:0]   addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);
endmodule

module fakeregfile_32x46 (
  input  logic         rclk,
  input  logic         ren_in,
  input  logic [4:0]   raddr_in,
  output logic [45:0]  rdata_out,
  input  logic         wclk,
  input  logic         wen_in,
  input  logic [4:0]   waddr_in,
  input  logic [45:0]  wdata_in,
  input  logic [45:0]  wmask_in
);
endmodule
