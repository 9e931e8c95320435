// ============================================================================
// cpr_acc_lane.sv  FI32 accumulate lane pipeline
// ============================================================================
module cpr_acc_lane
  import cpr_pkg::*;
(
  input logic i_clk,

  input dot_t     i_dot,
  input dot_exp_t i_exp,

  input logic  i_use_running,
  input fi32_t i_running,

  output fi32_t o_result
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned XEXP_W = 11;
  localparam int unsigned GUARD_W = 3;
  localparam int unsigned ALIGN_W = FRAC_W + GUARD_W;
  localparam int unsigned SUM_W = ALIGN_W + 2;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned FRAC_IN = FRAC_W + 1;

  typedef logic signed [XEXP_W-1:0] xexp_t;
  typedef logic signed [FRAC_W-1:0] frac_t;
  typedef logic signed [ALIGN_W-1:0] align_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SUM_W-2:0] add_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  localparam xexp_t EXP_FLOOR = xexp_t'(FI32_EXP_MIN);
  localparam xexp_t EXP_CEIL = xexp_t'(FI32_EXP_MAX);
  localparam shift_t SHIFT_MAX = '1;
  localparam frac_t FRAC_MIN = {1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam frac_t FRAC_HALF_N = {2'b11, {(FRAC_W - 2) {1'b0}}};
  localparam frac_t FRAC_HALF_P = {2'b01, {(FRAC_W - 2) {1'b0}}};
  localparam logic signed [FRAC_IN-1:0] FRAC_CARRY = {2'b01, {(FRAC_IN - 2) {1'b0}}};

  // Redundant sign bits: leading zeros of the bitwise difference of
  // neighbouring bits
  function automatic shift_t sign_bits_frac(frac_t value);
    logic   [FRAC_W-2:0] diff;
    shift_t              count;
    logic                found;
    diff  = value[FRAC_W-1:1] ^ value[FRAC_W-2:0];
    count = shift_t'(FRAC_W - 1);
    found = 1'b0;
    for (int i = FRAC_W - 2; i >= 0; i--) begin
      if (!found && diff[i]) begin
        count = shift_t'(FRAC_W - 2 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  function automatic shift_t sign_bits_sum(sum_t value);
    logic   [SUM_W-2:0] diff;
    shift_t             count;
    logic               found;
    diff  = value[SUM_W-1:1] ^ value[SUM_W-2:0];
    count = shift_t'(SUM_W - 1);
    found = 1'b0;
    for (int i = SUM_W - 2; i >= 0; i--) begin
      if (!found && diff[i]) begin
        count = shift_t'(SUM_W - 2 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // ==========================================================================
  // S1: normalize the block product
  // ==========================================================================
  // A zero operand is placed at the smallest exponent, so that it never
  // becomes the larger operand of the add and needs no special case.
  frac_t  dot_frac;
  shift_t dot_lz;
  frac_t  b_frac_r;
  xexp_t  b_exp_r;

  assign dot_frac = frac_t'(i_dot);
  assign dot_lz   = sign_bits_frac(dot_frac);

  always_ff @(posedge i_clk) begin
    if (i_dot == '0) begin
      b_frac_r <= '0;
      b_exp_r  <= EXP_FLOOR;
    end else begin
      b_frac_r <= dot_frac <<< dot_lz;
      b_exp_r  <= xexp_t'(i_exp) - xexp_t'(dot_lz);
    end
  end

  // ==========================================================================
  // S2: swap and align with guard and sticky bits
  // ==========================================================================
  // The running value arrives here from the buffer read issued with the row.
  frac_t                  a_frac;
  xexp_t                  a_exp;
  logic                   a_mask;
  logic signed [XEXP_W:0] exp_diff;
  logic                   a_larger;
  frac_t                  big_frac;
  frac_t                  small_frac;
  xexp_t                  big_exp;
  logic        [XEXP_W:0] gap;
  shift_t                 gap_sat;
  align_t                 small_ext;
  logic        [XEXP_W:0] floor_gap;

  frac_t                  x_frac_r;
  align_t                 y_align_r;
  logic                   sticky_r;
  xexp_t                  x_exp_r;
  shift_t                 norm_max_r;
  logic                   mask2_r;

  always_comb begin
    a_frac = i_running.frac;
    a_exp  = xexp_t'(i_running.exp);
    a_mask = i_use_running && (i_running == FI32_MASK);
    if (!i_use_running || i_running.frac == '0) begin
      a_frac = '0;
      a_exp  = EXP_FLOOR;
    end

    exp_diff = (XEXP_W + 1)'(a_exp) - (XEXP_W + 1)'(b_exp_r);
    a_larger = !exp_diff[XEXP_W];
    if (a_larger) begin
      big_frac   = a_frac;
      small_frac = b_frac_r;
      big_exp    = a_exp;
      gap        = exp_diff;
    end else begin
      big_frac   = b_frac_r;
      small_frac = a_frac;
      big_exp    = b_exp_r;
      gap        = -exp_diff;
    end
    gap_sat   = (gap > (XEXP_W + 1)'(SHIFT_MAX)) ? SHIFT_MAX : shift_t'(gap);
    small_ext = {small_frac, {GUARD_W{1'b0}}};

    // Largest left shift that keeps the result exponent at or above -128
    floor_gap = (XEXP_W + 1)'(big_exp) - (XEXP_W + 1)'(EXP_FLOOR) + (XEXP_W + 1)'(1);
  end

  always_ff @(posedge i_clk) begin
    x_frac_r   <= big_frac;
    y_align_r  <= small_ext >>> gap_sat;
    sticky_r   <= |(small_ext & ~({ALIGN_W{1'b1}} << gap_sat));
    x_exp_r    <= big_exp;
    norm_max_r <= (floor_gap > (XEXP_W + 1)'(SHIFT_MAX)) ? SHIFT_MAX : shift_t'(floor_gap);
    mask2_r    <= a_mask;
  end

  // ==========================================================================
  // S3: add and count leading sign bits
  // ==========================================================================
  // The sticky bit sits below the sum. Whenever it can be set the sum keeps
  // at least 26 significant bits, so the normalizing shift never moves it
  // into the guard position.
  align_t x_align;
  sum_t   sum;
  shift_t sum_lz;
  shift_t norm_shift;

  sum_t   sum_r;
  shift_t norm_shift_r;
  logic   lowered_r;
  xexp_t  x_exp3_r;
  logic   mask3_r;

  assign x_align    = {x_frac_r, {GUARD_W{1'b0}}};
  assign sum        = {add_t'(x_align) + add_t'(y_align_r), sticky_r};
  assign sum_lz     = sign_bits_sum(sum);
  assign norm_shift = (sum_lz < norm_max_r) ? sum_lz : norm_max_r;

  always_ff @(posedge i_clk) begin
    sum_r        <= sum;
    norm_shift_r <= norm_shift;
    lowered_r    <= (norm_shift < norm_max_r);
    x_exp3_r     <= x_exp_r;
    mask3_r      <= mask2_r;
  end

  // ==========================================================================
  // S4: normalize and round to nearest even
  // ==========================================================================
  sum_t                      shifted;
  frac_t                     trunc;
  logic                      guard;
  logic                      rest;
  logic signed [FRAC_IN-1:0] rounded;
  xexp_t                     norm_exp;
  frac_t                     frac_fix;
  xexp_t                     exp_fix;

  frac_t                     res_frac_r;
  xexp_t                     res_exp_r;
  logic                      mask4_r;

  always_comb begin
    shifted  = sum_r <<< norm_shift_r;
    trunc    = shifted[SUM_W-1-:FRAC_W];
    guard    = shifted[SUM_W-1-FRAC_W];
    rest     = |shifted[SUM_W-2-FRAC_W:0];
    rounded  = FRAC_IN'(trunc) + FRAC_IN'(guard && (rest || trunc[0]));
    norm_exp = x_exp3_r + xexp_t'(1) - xexp_t'(norm_shift_r);

    frac_fix = frac_t'(rounded);
    exp_fix  = norm_exp;
    // Carry out of the fraction: one exponent up
    if (rounded == FRAC_CARRY) begin
      frac_fix = FRAC_HALF_P;
      exp_fix  = norm_exp + xexp_t'(1);
      // -2^22 is kept as -2^23 one exponent lower
    end else if (frac_t'(rounded) == FRAC_HALF_N && lowered_r) begin
      frac_fix = FRAC_MIN;
      exp_fix  = norm_exp - xexp_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    res_frac_r <= frac_fix;
    res_exp_r  <= exp_fix;
    mask4_r    <= mask3_r;
  end

  // ==========================================================================
  // Saturate and pack
  // ==========================================================================
  // Left unregistered, so that the buffer write follows S4 directly.
  always_comb begin
    if (mask4_r) begin
      o_result = FI32_MASK;
    end else if (res_frac_r == '0) begin
      o_result = FI32_ZERO;
    end else if (res_exp_r > EXP_CEIL || (res_exp_r == EXP_CEIL && res_frac_r == FRAC_MIN)) begin
      o_result = res_frac_r[FRAC_W-1] ? FI32_MAX_NEG : FI32_MAX_POS;
    end else begin
      o_result = '{exp: res_exp_r[EXP_W-1:0], frac: res_frac_r};
    end
  end

endmodule
