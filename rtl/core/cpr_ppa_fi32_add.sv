// ============================================================================
// cpr_ppa_fi32_add.sv  Exact two-operand add rounded to FI32
// ============================================================================
module cpr_ppa_fi32_add
  import cpr_pkg::*;
  import cpr_ppa_pkg::*;
#(
  parameter int unsigned OP_W = FRAC_W + 1,
  // Gap registered one-hot, for an adder whose A3 is critical
  parameter bit GAP_DECODED = 1'b0
) (
  input logic i_clk,

  // a x 2^a_exp + b x 2^b_exp, or a - b, or the mask code
  input logic signed [        OP_W-1:0] i_a,
  input xexp_t                         i_a_exp,
  input logic        [$clog2(OP_W)-1:0] i_a_lead,
  input logic signed [        OP_W-1:0] i_b,
  input xexp_t                         i_b_exp,
  input logic        [$clog2(OP_W)-1:0] i_b_lead,
  input logic                          i_b_negate,
  input logic                          i_mask,

  output fi32_t o_result
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned GUARD_W = 3;
  localparam int unsigned ALIGN_W = OP_W + GUARD_W;
  localparam int unsigned SUM_W = ALIGN_W + 2;
  localparam int unsigned GAP_W = $clog2(ALIGN_W + 1);
  localparam int unsigned FINE_W = 3;
  localparam int unsigned FINE_N = 1 << FINE_W;
  localparam int unsigned COARSE_N = ALIGN_W / FINE_N + 1;

  typedef logic signed [OP_W-1:0] op_t;
  typedef logic signed [ALIGN_W-1:0] align_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [GAP_W-1:0] gap_t;
  typedef logic [FINE_W-1:0] fine_t;
  typedef logic [FINE_N-1:0] fine_sel_t;
  typedef logic [COARSE_N-1:0] coarse_sel_t;

  localparam gap_t GAP_MAX = gap_t'(ALIGN_W);

  // ==========================================================================
  // Gap decode
  // ==========================================================================
  // A gap of at most GAP_MAX is a multiple of eight and a rest of 0 to 7
  function automatic gap_t gap_clamp(xexp_t distance);
    return (distance > xexp_t'(GAP_MAX)) ? GAP_MAX : gap_t'(distance);
  endfunction

  function automatic coarse_sel_t gap_coarse(xexp_t distance);
    return coarse_sel_t'(1) << (gap_clamp(distance) >> FINE_W);
  endfunction

  function automatic fine_sel_t gap_fine(xexp_t distance);
    return fine_sel_t'(1) << fine_t'(gap_clamp(distance));
  endfunction

  // ==========================================================================
  // A1: normalize both operands
  // ==========================================================================
  // The leading sign counts come with the operands, for b those of -b when
  // it is negated. A zero operand is placed below every exponent, so that it
  // is never the larger operand and needs no special case.
  op_t   a1_r;
  xexp_t a1_exp_r;
  op_t   b1_r;
  xexp_t b1_exp_r;
  logic  negate1_r;
  logic  mask1_r;

  always_ff @(posedge i_clk) begin
    if (i_a == '0) begin
      a1_r     <= '0;
      a1_exp_r <= XEXP_ZERO;
    end else begin
      a1_r     <= i_a <<< i_a_lead;
      a1_exp_r <= i_a_exp - xexp_t'(i_a_lead);
    end
    if (i_b == '0) begin
      b1_r     <= '0;
      b1_exp_r <= XEXP_ZERO;
    end else begin
      b1_r     <= i_b <<< i_b_lead;
      b1_exp_r <= i_b_exp - xexp_t'(i_b_lead);
    end
    negate1_r <= i_b_negate;
    mask1_r   <= i_mask;
  end

  // ==========================================================================
  // A2: negate b, compare exponents and swap
  // ==========================================================================
  // b is shifted before it is negated. The shifted value can wrap, but its
  // negation is -b shifted, which fits by the choice of the count.
  op_t   b_value;
  xexp_t a_minus_b;
  xexp_t b_minus_a;
  logic  a_larger;
  op_t   big2_r;
  op_t   small2_r;
  xexp_t exp2_r;
  logic  mask2_r;

  always_comb begin
    a_minus_b = a1_exp_r - b1_exp_r;
    b_minus_a = b1_exp_r - a1_exp_r;
    a_larger  = !a_minus_b[XEXP_W-1];
    b_value   = negate1_r ? -b1_r : b1_r;
  end

  always_ff @(posedge i_clk) begin
    big2_r   <= a_larger ? a1_r : b_value;
    small2_r <= a_larger ? b_value : a1_r;
    exp2_r   <= a_larger ? a1_exp_r : b1_exp_r;
    mask2_r  <= mask1_r;
  end

  // ==========================================================================
  // A2 and A3: align the smaller operand
  // ==========================================================================
  // The sticky bit collects what the shift drops. With GAP_DECODED the gap
  // is registered as a one-hot multiple of eight and a one-hot rest, so that
  // the shift in A3 starts from its selects and not from a decoder. Both
  // differences are decoded and the compare picks one, because the compare
  // is late and already drives every swap.
  align_t small_ext;
  align_t small_shift;
  logic   small_sticky;

  assign small_ext = {small2_r, {GUARD_W{1'b0}}};

  if (GAP_DECODED) begin : g_gap_decoded
    coarse_sel_t coarse2_r;
    fine_sel_t   fine2_r;
    align_t      coarse_shift;
    logic        coarse_sticky;
    logic        fine_sticky;

    always_ff @(posedge i_clk) begin
      coarse2_r <= a_larger ? gap_coarse(a_minus_b) : gap_coarse(b_minus_a);
      fine2_r   <= a_larger ? gap_fine(a_minus_b) : gap_fine(b_minus_a);
    end

    // Each shifted copy is assigned before it is masked, because an unsigned
    // mask in the same expression makes >>> a logical shift
    always_comb begin
      align_t shifted;
      coarse_shift  = '0;
      coarse_sticky = 1'b0;
      for (int step = 0; step < int'(COARSE_N); step++) begin
        shifted        = small_ext >>> (step * FINE_N);
        coarse_shift  |= {ALIGN_W{coarse2_r[step]}} & shifted;
        coarse_sticky |= coarse2_r[step] &&
                         |(small_ext & ~({ALIGN_W{1'b1}} << (step * FINE_N)));
      end

      small_shift = '0;
      fine_sticky = 1'b0;
      for (int step = 0; step < int'(FINE_N); step++) begin
        shifted      = coarse_shift >>> step;
        small_shift |= {ALIGN_W{fine2_r[step]}} & shifted;
        fine_sticky |= fine2_r[step] && |(coarse_shift & ~({ALIGN_W{1'b1}} << step));
      end
      small_sticky = coarse_sticky || fine_sticky;
    end
  end else begin : g_gap_binary
    gap_t gap2_r;

    always_ff @(posedge i_clk) begin
      gap2_r <= gap_clamp(a_larger ? a_minus_b : b_minus_a);
    end

    always_comb begin
      small_shift  = small_ext >>> gap2_r;
      small_sticky = |(small_ext & ~({ALIGN_W{1'b1}} << gap2_r));
    end
  end

  // ==========================================================================
  // A3: add
  // ==========================================================================
  // The sticky bit sits below the sum. When it can be set the larger operand
  // is normalized and the gap is above the guard bits, so the sum keeps more
  // significant bits than the fraction and the guard never reaches it. The
  // sum is formed in three parts, the upper two for either carry into them.
  // With GAP_DECODED the short shift leaves the carry chains longest, and
  // the low part is longer by the guard bits, which take no carry. The part
  // sums carry keep, because synthesis otherwise joins the selects back into
  // one carry chain, which does not fit the stage behind the shift.
  localparam int unsigned WIDE_W = ALIGN_W + 1;
  localparam int unsigned LOW_EXTRA = GAP_DECODED ? GUARD_W : 0;
  localparam int unsigned MID_W = (WIDE_W - LOW_EXTRA + 2) / 3;
  localparam int unsigned LOW_W = MID_W + LOW_EXTRA;
  localparam int unsigned TOP_W = WIDE_W - LOW_W - MID_W;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [LOW_W:0] low_sum_t;
  typedef logic [MID_W:0] mid_sum_t;
  typedef logic [TOP_W-1:0] top_sum_t;

  align_t              big_ext;
  wide_t               big_wide;
  wide_t               small_wide;
  (* keep *) low_sum_t low_sum;
  (* keep *) mid_sum_t mid_sum;
  (* keep *) mid_sum_t mid_sum_inc;
  (* keep *) top_sum_t top_sum;
  (* keep *) top_sum_t top_sum_inc;
  mid_sum_t            mid_sel;
  sum_t                sum3_r;
  xexp_t               exp3_r;
  logic                mask3_r;

  always_comb begin
    big_ext     = {big2_r, {GUARD_W{1'b0}}};
    big_wide    = wide_t'(big_ext);
    small_wide  = wide_t'(small_shift);

    low_sum     = low_sum_t'(big_wide[0+:LOW_W]) + low_sum_t'(small_wide[0+:LOW_W]);
    mid_sum     = mid_sum_t'(big_wide[LOW_W+:MID_W]) + mid_sum_t'(small_wide[LOW_W+:MID_W]);
    mid_sum_inc = mid_sum_t'(big_wide[LOW_W+:MID_W]) + mid_sum_t'(small_wide[LOW_W+:MID_W]) +
                  mid_sum_t'(1);
    top_sum     = big_wide[WIDE_W-1-:TOP_W] + small_wide[WIDE_W-1-:TOP_W];
    top_sum_inc = big_wide[WIDE_W-1-:TOP_W] + small_wide[WIDE_W-1-:TOP_W] + top_sum_t'(1);
    mid_sel     = low_sum[LOW_W] ? mid_sum_inc : mid_sum;
  end

  always_ff @(posedge i_clk) begin
    sum3_r  <= {mid_sel[MID_W] ? top_sum_inc : top_sum, mid_sel[MID_W-1:0],
                low_sum[LOW_W-1:0], small_sticky};
    exp3_r  <= exp2_r - xexp_t'(GUARD_W + 1);
    mask3_r <= mask2_r;
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================
  /* verilator lint_off PINCONNECTEMPTY */
  cpr_ppa_fi32_round #(
    .NUM_W(SUM_W)
  ) u_round (
    .i_clk   (i_clk),
    .i_num   (sum3_r),
    .i_exp   (exp3_r),
    .i_mask  (mask3_r),
    .o_result(o_result),
    .o_mask  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
