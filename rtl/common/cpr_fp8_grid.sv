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

  localparam int unsigned BINADES = 18;
  localparam int unsigned SCALED_W = E4M3_MANT_W + 3;
  localparam int unsigned DROP_MAX = SCALED_W + 1;
  localparam int unsigned DROP_W = $clog2(DROP_MAX + 1);
  localparam int unsigned WIDE_W = SCALED_W + DROP_MAX;

  typedef logic [BINADES-1:0] binade_set_t;
  typedef logic [SCALED_W-1:0] scaled_t;
  typedef logic [DROP_W-1:0] drop_t;
  typedef logic [WIDE_W-1:0] wide_t;

  // ==========================================================================
  // Element decode and the largest binade
  // ==========================================================================
  e4m3_t        elem_d[BLOCK];
  logic         live  [BLOCK];
  binade_set_t  present;
  e4m3_binade_t top;
  logic         any_live;

  always_comb begin
    present = '0;
    for (int i = 0; i < BLOCK; i++) begin
      elem_d[i] = e4m3_decode(i_word[i*ELEM_W+:ELEM_W]);
      live[i]   = !elem_d[i].zero && !(i_masked && i_word[i*ELEM_W+:ELEM_W] == E4M3_MASK);
      if (live[i]) begin
        present[elem_d[i].binade] = 1'b1;
      end
    end

    top = '0;
    for (int k = 0; k < BINADES; k++) begin
      if (present[k]) begin
        top = e4m3_binade_t'(k);
      end
    end
    any_live = |present;
  end

  // ==========================================================================
  // Rounding to multiples of 2^(kmax - 6)
  // ==========================================================================
  // The largest element scales to 64 to 120. A smaller binade shifts right
  // and rounds to nearest even, and eight places or more leave nothing.
  always_comb begin
    for (int i = 0; i < BLOCK; i++) begin
      e4m3_binade_t drop;
      drop_t        amount;
      wide_t        wide;
      scaled_t      kept;
      scaled_t      mag;

      drop   = top - elem_d[i].binade;
      amount = (drop > e4m3_binade_t'(DROP_MAX)) ? drop_t'(DROP_MAX) : drop_t'(drop);
      wide   = {elem_d[i].mant, 3'b000, {DROP_MAX{1'b0}}} >> amount;
      kept   = wide[WIDE_W-1-:SCALED_W];
      mag    = kept + scaled_t'(wide[DROP_MAX-1] && ((|wide[DROP_MAX-2:0]) || kept[0]));
      if (!live[i]) begin
        mag = '0;
      end
      o_elem[i] = elem_d[i].negative ? -elem_t'(mag) : elem_t'(mag);
    end
  end

  assign o_adjust = any_live ? exp_adj_t'(top) - E4M3_ADJUST_OFFSET : '0;

endmodule
