// ============================================================================
// cpr_fp8_round.sv  MXFP8 elements onto the grid of their block
// ============================================================================
module cpr_fp8_round
  import cpr_pkg::*;
(
  input word_t        i_word,
  // Give 0xFF a zero element
  input logic         i_masked,
  // Largest binade of the block and whether it holds a live element
  input e4m3_binade_t i_top,
  input logic         i_live,

  output elem_t [BLOCK-1:0] o_elem,
  output exp_adj_t          o_adjust
);

  localparam int unsigned SCALED_W = E4M3_MANT_W + 3;
  localparam int unsigned DROP_MAX = SCALED_W + 1;
  localparam int unsigned DROP_W = $clog2(DROP_MAX + 1);
  localparam int unsigned WIDE_W = SCALED_W + DROP_MAX;

  typedef logic [SCALED_W-1:0] scaled_t;
  typedef logic [DROP_W-1:0] drop_t;
  typedef logic [WIDE_W-1:0] wide_t;

  // The largest element scales to 64 to 120. A smaller binade shifts right
  // and rounds to nearest even, and eight places or more leave nothing. The
  // sign is applied in the rounding add.
  always_comb begin
    for (int i = 0; i < BLOCK; i++) begin
      logic [ELEM_W-1:0] code;
      e4m3_t             elem;
      e4m3_binade_t      drop;
      drop_t             amount;
      wide_t             wide;
      scaled_t           kept;
      logic              round_up;
      logic              dead;

      code     = i_word[i*ELEM_W+:ELEM_W];
      elem     = e4m3_decode(code);
      dead     = elem.zero || (i_masked && code == E4M3_MASK);
      drop     = i_top - elem.binade;
      amount   = (drop > e4m3_binade_t'(DROP_MAX)) ? drop_t'(DROP_MAX) : drop_t'(drop);
      wide     = {elem.mant, 3'b000, {DROP_MAX{1'b0}}} >> amount;
      kept     = dead ? '0 : wide[WIDE_W-1-:SCALED_W];
      round_up = !dead && wide[DROP_MAX-1] && ((|wide[DROP_MAX-2:0]) || kept[0]);
      o_elem[i] = elem_t'({1'b0, kept} ^ {ELEM_W{elem.negative}}) +
                  elem_t'({{(ELEM_W - 1) {1'b0}}, round_up ^ elem.negative});
    end
  end

  assign o_adjust = i_live ? exp_adj_t'(i_top) - E4M3_ADJUST_OFFSET : '0;

endmodule
