// ============================================================================
// cpr_ppa_fi32_round.sv  Exact value to FI32, round to nearest even
// ============================================================================
module cpr_ppa_fi32_round
  import cpr_pkg::*;
  import cpr_ppa_pkg::*;
#(
  parameter int unsigned NUM_W = 48
) (
  input logic i_clk,

  // Value num x 2^exp, or the mask code
  input logic signed [NUM_W-1:0] i_num,
  input xexp_t                   i_exp,
  input logic                    i_mask,

  output fi32_t o_result
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned CNT_W = $clog2(NUM_W + 1);
  localparam int unsigned WIN_W = NUM_W + FRAC_W;
  localparam int unsigned SHIFT_W = $clog2(WIN_W + 1);
  localparam int signed K_MIN = 1 - int'(FRAC_W);
  localparam int signed K_MAX = int'(NUM_W) + 1;

  typedef logic signed [NUM_W-1:0] num_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic signed [FRAC_W-1:0] frac_t;

  localparam frac_t FRAC_MIN = {1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam frac_t FRAC_HALF_N = {2'b11, {(FRAC_W - 2) {1'b0}}};
  localparam frac_t FRAC_HALF_P = {2'b01, {(FRAC_W - 2) {1'b0}}};
  localparam xexp_t EXP_FLOOR = xexp_t'(FI32_EXP_MIN);
  localparam xexp_t EXP_CEIL = xexp_t'(FI32_EXP_MAX);

  // ==========================================================================
  // R1: leading sign bits and trailing zeros
  // ==========================================================================
  num_t  num1_r;
  xexp_t exp1_r;
  cnt_t  lead1_r;
  cnt_t  trail1_r;
  logic  mask1_r;

  always_ff @(posedge i_clk) begin
    num1_r   <= i_num;
    exp1_r   <= i_exp;
    lead1_r  <= cnt_t'(lead_signs(LEAD_MAX_W'(i_num), NUM_W));
    trail1_r <= cnt_t'(trail_count(LEAD_MAX_W'(i_num), NUM_W));
    mask1_r  <= i_mask;
  end

  // ==========================================================================
  // R2: result exponent and window shift
  // ==========================================================================
  // The window is the 24-bit fraction at exponent e, the smallest one at or
  // above -128 that holds the value. k = e - exp is the right shift that
  // brings the value to it, negative for a left shift.
  xexp_t top_exp;
  xexp_t res_exp;
  xexp_t k_full;
  num_t  num2_r;
  xexp_t exp2_r;
  xexp_t k2_r;
  cnt_t  trail2_r;
  logic  zero2_r;
  logic  mask2_r;

  always_comb begin
    top_exp = exp1_r + xexp_t'(NUM_W - FRAC_W) - xexp_t'(lead1_r);
    res_exp = (top_exp < EXP_FLOOR) ? EXP_FLOOR : top_exp;
    k_full  = res_exp - exp1_r;
  end

  always_ff @(posedge i_clk) begin
    num2_r   <= num1_r;
    exp2_r   <= res_exp;
    k2_r     <= (k_full > xexp_t'(K_MAX)) ? xexp_t'(K_MAX) : k_full;
    trail2_r <= trail1_r;
    zero2_r  <= (num1_r == '0);
    mask2_r  <= mask1_r;
  end

  // ==========================================================================
  // R3: shift to the window with guard and sticky
  // ==========================================================================
  // The value is first placed FRAC_W bits up, so that every shift is a
  // right shift. Bit 0 of the shifted vector is the guard.
  logic signed [WIN_W-1:0] wide;
  // Bits above the window are redundant sign bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WIN_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  shift_t                amount;
  frac_t                 trunc3_r;
  logic                  guard3_r;
  logic                  sticky3_r;
  xexp_t                 exp3_r;
  logic                  zero3_r;
  logic                  mask3_r;

  always_comb begin
    wide    = {num2_r, {FRAC_W{1'b0}}};
    amount  = shift_t'(k2_r - xexp_t'(K_MIN));
    shifted = wide >>> amount;
  end

  always_ff @(posedge i_clk) begin
    trunc3_r  <= shifted[FRAC_W:1];
    guard3_r  <= shifted[0];
    sticky3_r <= (xexp_t'(trail2_r) < k2_r - xexp_t'(1));
    exp3_r    <= exp2_r;
    zero3_r   <= zero2_r;
    mask3_r   <= mask2_r;
  end

  // ==========================================================================
  // R4: round, renormalize and saturate
  // ==========================================================================
  // A carry out of the fraction moves one exponent up. A negative value
  // that rounds up to -2^22 is written as -2^23 one exponent lower. The
  // special cases are decoded from the truncated fraction and the round bit
  // in parallel with the increment.
  logic      round_up;
  frac_t     rounded;
  logic      carry_out;
  logic      half_neg;
  logic      frac_zero;
  logic      frac_min;
  logic      saturate;
  fi32_t     result;

  always_comb begin
    round_up  = guard3_r && (sticky3_r || trunc3_r[0]);
    rounded   = trunc3_r + frac_t'(round_up);
    carry_out = round_up && (trunc3_r == ~FRAC_MIN);
    half_neg  = (exp3_r > EXP_FLOOR) &&
                (round_up ? (trunc3_r == FRAC_HALF_N - frac_t'(1)) : (trunc3_r == FRAC_HALF_N));
    frac_zero = round_up ? (trunc3_r == '1) : (trunc3_r == '0);
    frac_min  = !round_up && (trunc3_r == FRAC_MIN);

    if (carry_out) begin
      saturate = (exp3_r >= EXP_CEIL);
    end else if (half_neg) begin
      saturate = (exp3_r > EXP_CEIL);
    end else begin
      saturate = (exp3_r > EXP_CEIL) || (exp3_r == EXP_CEIL && frac_min);
    end

    if (mask3_r) begin
      result = FI32_MASK;
    end else if (zero3_r || frac_zero) begin
      result = FI32_ZERO;
    end else if (saturate) begin
      result = (trunc3_r[FRAC_W-1] && !carry_out) ? FI32_MAX_NEG : FI32_MAX_POS;
    end else if (carry_out) begin
      result = '{exp: EXP_W'(exp3_r + xexp_t'(1)), frac: FRAC_HALF_P};
    end else if (half_neg) begin
      result = '{exp: EXP_W'(exp3_r - xexp_t'(1)), frac: FRAC_MIN};
    end else begin
      result = '{exp: exp3_r[EXP_W-1:0], frac: rounded};
    end
  end

  always_ff @(posedge i_clk) begin
    o_result <= result;
  end

endmodule
