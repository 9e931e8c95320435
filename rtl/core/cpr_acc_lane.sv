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
  input logic  i_force_mask,
  input fi32_t i_running,

  output fi32_t o_result
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // Products span exponents -286 to 258, so after the normalizing shift of
  // S1 (down to -309) and the carry of S6 every exponent fits this width.
  localparam int unsigned XEXP_W = DOT_EXP_W;
  localparam int unsigned GUARD_W = 3;
  localparam int unsigned ALIGN_W = FRAC_W + GUARD_W;
  localparam int unsigned SUM_W = ALIGN_W + 2;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SEARCH_W = 2 ** SHIFT_W;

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

  // Leading zeros by a tree of halves, for a value with a bit set
  function automatic shift_t lead_zeros(logic [SEARCH_W-1:0] value);
    logic   [SEARCH_W-1:0] found;
    shift_t                count [SEARCH_W];
    for (int j = 0; j < SEARCH_W; j++) begin
      found[j] = value[SEARCH_W-1-j];
      count[j] = '0;
    end
    for (int level = 0; level < SHIFT_W; level++) begin
      for (int j = 0; j < (SEARCH_W >> (level + 1)); j++) begin
        count[j] = found[2*j] ? count[2*j] : (count[2*j+1] | shift_t'(1 << level));
        found[j] = found[2*j] || found[2*j+1];
      end
    end
    return count[0];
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
  // S2: compare exponents and swap
  // ==========================================================================
  // The running value arrives here from the buffer read issued with the row.
  // Both exponent differences are formed, so that the gap needs no negation
  // after the compare.
  frac_t                  a_frac;
  xexp_t                  a_exp;
  logic                   a_mask;
  logic                   a_zero;
  xexp_t                  read_exp;
  logic signed [XEXP_W:0] a_minus_b;
  logic signed [XEXP_W:0] b_minus_a;
  logic signed [XEXP_W:0] read_minus_b;
  logic signed [XEXP_W:0] b_minus_read;
  logic signed [XEXP_W:0] floor_minus_b;
  logic signed [XEXP_W:0] b_minus_floor;
  logic                   a_larger;
  frac_t                  big_frac;
  frac_t                  small_frac;
  xexp_t                  big_exp;
  logic        [XEXP_W:0] gap;
  logic        [XEXP_W:0] a_floor_gap;
  logic        [XEXP_W:0] b_floor_gap;
  shift_t                 a_norm_max;
  shift_t                 b_norm_max;

  frac_t                  x_frac_r;
  frac_t                  y_frac_r;
  shift_t                 gap_r;
  xexp_t                  x_exp_r;
  shift_t                 norm_max_r;
  logic                   mask2_r;

  // The zero check of the running fraction is as slow as the exponent
  // difference, so the differences are formed for the read exponent and for
  // the floor side by side, and the check selects between them.
  always_comb begin
    a_zero   = !i_use_running || i_running.frac == '0;
    read_exp = xexp_t'(i_running.exp);
    a_frac   = a_zero ? '0 : i_running.frac;
    a_exp    = a_zero ? EXP_FLOOR : read_exp;
    a_mask   = (i_use_running && (i_running == FI32_MASK)) || i_force_mask;

    read_minus_b  = (XEXP_W + 1)'(read_exp) - (XEXP_W + 1)'(b_exp_r);
    b_minus_read  = (XEXP_W + 1)'(b_exp_r) - (XEXP_W + 1)'(read_exp);
    floor_minus_b = (XEXP_W + 1)'(EXP_FLOOR) - (XEXP_W + 1)'(b_exp_r);
    b_minus_floor = (XEXP_W + 1)'(b_exp_r) - (XEXP_W + 1)'(EXP_FLOOR);
    a_minus_b     = a_zero ? floor_minus_b : read_minus_b;
    b_minus_a     = a_zero ? b_minus_floor : b_minus_read;
    a_larger      = !a_minus_b[XEXP_W];
    if (a_larger) begin
      big_frac   = a_frac;
      small_frac = b_frac_r;
      big_exp    = a_exp;
      gap        = a_minus_b;
    end else begin
      big_frac   = b_frac_r;
      small_frac = a_frac;
      big_exp    = b_exp_r;
      gap        = b_minus_a;
    end

    // Largest left shift that keeps the result exponent at or above -128,
    // formed for both operands ahead of the swap
    a_floor_gap = a_zero ? (XEXP_W + 1)'(1) :
                  (XEXP_W + 1)'(read_exp) - (XEXP_W + 1)'(EXP_FLOOR) + (XEXP_W + 1)'(1);
    b_floor_gap = (XEXP_W + 1)'(b_exp_r) - (XEXP_W + 1)'(EXP_FLOOR) + (XEXP_W + 1)'(1);
    a_norm_max  = (a_floor_gap > (XEXP_W + 1)'(SHIFT_MAX)) ? SHIFT_MAX : shift_t'(a_floor_gap);
    b_norm_max  = (b_floor_gap > (XEXP_W + 1)'(SHIFT_MAX)) ? SHIFT_MAX : shift_t'(b_floor_gap);
  end

  always_ff @(posedge i_clk) begin
    x_frac_r   <= big_frac;
    y_frac_r   <= small_frac;
    gap_r      <= (gap > (XEXP_W + 1)'(SHIFT_MAX)) ? SHIFT_MAX : shift_t'(gap);
    x_exp_r    <= big_exp;
    norm_max_r <= a_larger ? a_norm_max : b_norm_max;
    mask2_r    <= a_mask;
  end

  // ==========================================================================
  // S3: align with guard and sticky bits
  // ==========================================================================
  align_t y_ext;

  frac_t  x_frac3_r;
  align_t y_align_r;
  logic   sticky_r;
  xexp_t  x_exp3_r;
  shift_t norm_max3_r;
  logic   mask3_r;

  assign y_ext = {y_frac_r, {GUARD_W{1'b0}}};

  always_ff @(posedge i_clk) begin
    x_frac3_r   <= x_frac_r;
    y_align_r   <= y_ext >>> gap_r;
    sticky_r    <= |(y_ext & ~({ALIGN_W{1'b1}} << gap_r));
    x_exp3_r    <= x_exp_r;
    norm_max3_r <= norm_max_r;
    mask3_r     <= mask2_r;
  end

  // ==========================================================================
  // S4: add
  // ==========================================================================
  // The sticky bit sits below the sum. Whenever it can be set the sum keeps
  // at least 26 significant bits, so the normalizing shift never moves it
  // into the guard position.
  align_t x_align;

  sum_t   sum_r;
  xexp_t  x_exp4_r;
  shift_t norm_max4_r;
  logic   mask4_r;

  assign x_align = {x_frac3_r, {GUARD_W{1'b0}}};

  always_ff @(posedge i_clk) begin
    sum_r       <= {add_t'(x_align) + add_t'(y_align_r), sticky_r};
    x_exp4_r    <= x_exp3_r;
    norm_max4_r <= norm_max3_r;
    mask4_r     <= mask3_r;
  end

  // ==========================================================================
  // S5: count leading sign bits and normalize
  // ==========================================================================
  // A stop bit placed at norm_max limits the count, so that no compare
  // follows it. The bit below the difference ends an all-zero search at
  // SUM_W - 1.
  logic   [   SUM_W-2:0] sign_diff;
  logic   [   SUM_W-2:0] stop;
  logic   [SEARCH_W-1:0] search;
  shift_t                norm_shift;
  sum_t                  shifted;

  frac_t                 trunc_r;
  logic                  guard_r;
  logic                  rest_r;
  logic                  lowered_r;
  shift_t                norm_shift_r;
  xexp_t                 exp_base_r;
  logic                  mask5_r;

  always_comb begin
    sign_diff = sum_r[SUM_W-1:1] ^ sum_r[SUM_W-2:0];
    for (int k = 0; k < SUM_W - 1; k++) begin
      stop[k] = (int'(norm_max4_r) == SUM_W - 2 - k);
    end
    search     = {sign_diff | stop, 1'b1, {(SEARCH_W - SUM_W) {1'b0}}};
    norm_shift = lead_zeros(search);
    shifted    = sum_r <<< norm_shift;
  end

  always_ff @(posedge i_clk) begin
    trunc_r      <= shifted[SUM_W-1-:FRAC_W];
    guard_r      <= shifted[SUM_W-1-FRAC_W];
    rest_r       <= |shifted[SUM_W-2-FRAC_W:0];
    lowered_r    <= (norm_shift < norm_max4_r);
    norm_shift_r <= norm_shift;
    exp_base_r   <= x_exp4_r + xexp_t'(1);
    mask5_r      <= mask4_r;
  end

  // ==========================================================================
  // S6: round to nearest even
  // ==========================================================================
  // The carry and the -2^22 cases are found from the truncated value, in
  // parallel with the increment and the exponent.
  logic  round_up;
  frac_t rounded;
  logic  carry_out;
  logic  half_neg;
  xexp_t norm_exp;
  frac_t frac_fix;
  xexp_t exp_fix;

  frac_t res_frac_r;
  xexp_t res_exp_r;
  logic  mask6_r;

  always_comb begin
    round_up  = guard_r && (rest_r || trunc_r[0]);
    rounded   = trunc_r + frac_t'(round_up);
    norm_exp  = exp_base_r - xexp_t'(norm_shift_r);
    carry_out = round_up && (trunc_r == ~FRAC_MIN);
    half_neg  = round_up ? (trunc_r == FRAC_HALF_N - frac_t'(1)) : (trunc_r == FRAC_HALF_N);

    frac_fix  = rounded;
    exp_fix   = norm_exp;
    // Carry out of the fraction: one exponent up
    if (carry_out) begin
      frac_fix = FRAC_HALF_P;
      exp_fix  = norm_exp + xexp_t'(1);
      // -2^22 is kept as -2^23 one exponent lower
    end else if (half_neg && lowered_r) begin
      frac_fix = FRAC_MIN;
      exp_fix  = norm_exp - xexp_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    res_frac_r <= frac_fix;
    res_exp_r  <= exp_fix;
    mask6_r    <= mask5_r;
  end

  // ==========================================================================
  // Saturate and pack
  // ==========================================================================
  // Left unregistered, so that the buffer write follows S6 directly.
  always_comb begin
    if (mask6_r) begin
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
