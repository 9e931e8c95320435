// ============================================================================
// cpr_ppa_fi32_add.sv  Exact two-operand add rounded to FI32
// ============================================================================
module cpr_ppa_fi32_add
  import cpr_pkg::*;
  import cpr_ppa_pkg::*;
#(
  parameter int unsigned OP_W = FRAC_W + 1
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
  localparam int unsigned LOW_W = ALIGN_W / 2;
  localparam int unsigned HIGH_W = ALIGN_W - LOW_W;

  typedef logic signed [OP_W-1:0] op_t;
  typedef logic signed [ALIGN_W-1:0] align_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [HIGH_W:0] high_sum_t;
  typedef logic [LOW_W:0] low_sum_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [GAP_W-1:0] gap_t;

  localparam gap_t GAP_MAX = gap_t'(ALIGN_W);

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
  xexp_t gap_full;
  op_t   big2_r;
  op_t   small2_r;
  xexp_t exp2_r;
  gap_t  gap2_r;
  logic  mask2_r;

  always_comb begin
    a_minus_b = a1_exp_r - b1_exp_r;
    b_minus_a = b1_exp_r - a1_exp_r;
    a_larger  = !a_minus_b[XEXP_W-1];
    gap_full  = a_larger ? a_minus_b : b_minus_a;
    b_value   = negate1_r ? -b1_r : b1_r;
  end

  always_ff @(posedge i_clk) begin
    big2_r   <= a_larger ? a1_r : b_value;
    small2_r <= a_larger ? b_value : a1_r;
    exp2_r   <= a_larger ? a1_exp_r : b1_exp_r;
    gap2_r   <= (gap_full > xexp_t'(GAP_MAX)) ? GAP_MAX : gap_t'(gap_full);
    mask2_r  <= mask1_r;
  end

  // ==========================================================================
  // A3: align the smaller operand and add the low half
  // ==========================================================================
  align_t   big_ext;
  align_t   small_ext;
  align_t   small_shift;
  low_sum_t low_sum;
  high_t    big3_r;
  high_t    small3_r;
  low_sum_t low3_r;
  logic     sticky3_r;
  xexp_t    exp3_r;
  logic     mask3_r;

  always_comb begin
    big_ext     = {big2_r, {GUARD_W{1'b0}}};
    small_ext   = {small2_r, {GUARD_W{1'b0}}};
    small_shift = small_ext >>> gap2_r;
    low_sum     = low_sum_t'(big_ext[LOW_W-1:0]) + low_sum_t'(small_shift[LOW_W-1:0]);
  end

  always_ff @(posedge i_clk) begin
    big3_r    <= big_ext[ALIGN_W-1:LOW_W];
    small3_r  <= small_shift[ALIGN_W-1:LOW_W];
    low3_r    <= low_sum;
    sticky3_r <= |(small_ext & ~({ALIGN_W{1'b1}} << gap2_r));
    exp3_r    <= exp2_r;
    mask3_r   <= mask2_r;
  end

  // ==========================================================================
  // A4: add the high half
  // ==========================================================================
  // The sticky bit sits below the sum. When it can be set the larger operand
  // is normalized and the gap is above the guard bits, so the sum keeps more
  // significant bits than the fraction and the guard never reaches it.
  high_sum_t high_sum;
  sum_t      sum4_r;
  xexp_t     exp4_r;
  logic      mask4_r;

  assign high_sum = high_sum_t'(big3_r) + high_sum_t'(small3_r) +
                    high_sum_t'({1'b0, low3_r[LOW_W]});

  always_ff @(posedge i_clk) begin
    sum4_r  <= {high_sum, low3_r[LOW_W-1:0], sticky3_r};
    exp4_r  <= exp3_r - xexp_t'(GUARD_W + 1);
    mask4_r <= mask3_r;
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================
  cpr_ppa_fi32_round #(
    .NUM_W(SUM_W)
  ) u_round (
    .i_clk   (i_clk),
    .i_num   (sum4_r),
    .i_exp   (exp4_r),
    .i_mask  (mask4_r),
    .o_result(o_result)
  );

endmodule
