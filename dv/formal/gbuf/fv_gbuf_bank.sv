// ============================================================================
// fv_gbuf_bank.sv  Bank stand-in without storage for the gbuf proof
// ============================================================================
// It replaces cpr_gbuf_bank in the proof, which is about grants and returns,
// not data. It keeps the bank's ports and returns zero.
module cpr_gbuf_bank
  import cpr_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 12,
  parameter int unsigned NUM_WRITERS = 4
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic [NUM_PORTS-1:0]                 i_grant,
  input  logic [NUM_PORTS-1:0][BANK_ROW_W-1:0] i_row,
  input  word_t [NUM_WRITERS-1:0]              i_wdata,
  output word_t                                o_rdata
);

  assign o_rdata = '0;

endmodule
