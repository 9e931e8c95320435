// ============================================================================
// cpr_fp8_top.sv  Largest binade of an MXFP8 block
// ============================================================================
module cpr_fp8_top
  import cpr_pkg::*;
(
  input word_t i_word,
  // Leave 0xFF out of the search
  input logic  i_masked,

  output e4m3_binade_t o_top,
  output logic         o_live
);

  localparam int unsigned BINADES = 18;

  typedef logic [BINADES-1:0] binade_set_t;

  // Binades present, one bit each, then the highest
  binade_set_t present;

  always_comb begin
    present = '0;
    for (int i = 0; i < BLOCK; i++) begin
      logic [ELEM_W-1:0] code;
      // The search reads only the binade and the zero flag
      /* verilator lint_off UNUSEDSIGNAL */
      e4m3_t             elem;
      /* verilator lint_on UNUSEDSIGNAL */
      code = i_word[i*ELEM_W+:ELEM_W];
      elem = e4m3_decode(code);
      if (!elem.zero && !(i_masked && code == E4M3_MASK)) begin
        present[elem.binade] = 1'b1;
      end
    end

    o_top = '0;
    for (int k = 0; k < BINADES; k++) begin
      if (present[k]) begin
        o_top = e4m3_binade_t'(k);
      end
    end
  end

  assign o_live = |present;

endmodule
