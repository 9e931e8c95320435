// ============================================================================
// cpr_fp8_grid.sv  MXFP8 block onto its integer grid
// ============================================================================
module cpr_fp8_grid
  import cpr_pkg::*;
(
  input word_t i_word,
  // Leave 0xFF out of the largest binade and give it a zero element
  input logic  i_masked,

  output elem_t [BLOCK-1:0] o_elem,
  output exp_adj_t          o_adjust
);

  e4m3_binade_t top;
  logic         live;

  cpr_fp8_top u_top (
    .i_word  (i_word),
    .i_masked(i_masked),
    .o_top   (top),
    .o_live  (live)
  );

  cpr_fp8_round u_round (
    .i_word  (i_word),
    .i_masked(i_masked),
    .i_top   (top),
    .i_live  (live),
    .o_elem  (o_elem),
    .o_adjust(o_adjust)
  );

endmodule
