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

  output fi32_t o_result,
  output logic  o_mask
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
  // R1: window shift amount and sticky
  // ==========================================================================
  // The window is the 24-bit fraction at exponent e, the smallest one at or
  // above -128 that holds the value. k = e - exp is the right shift that
  // brings the value to it, negative for a left shift. k is the larger of
  // the normalizing shift, which needs the count, and the shift to the
  // floor, which needs only the exponent, so the two are formed side by
  // side.
  cnt_t   lead;
  cnt_t   trail;
  xexp_t  k_norm;
  xexp_t  k_floor;
  logic   at_floor;
  xexp_t  k;
  num_t   num1_r;
  shift_t amount1_r;
  logic   sticky1_r;
  xexp_t  exp1_r;
  logic   zero1_r;
  logic   mask1_r;

  always_comb begin
    lead     = cnt_t'(lead_signs(LEAD_MAX_W'(i_num), NUM_W));
    trail    = cnt_t'(trail_count(LEAD_MAX_W'(i_num), NUM_W));
    k_norm   = xexp_t'(NUM_W - FRAC_W) - xexp_t'(lead);
    k_floor  = EXP_FLOOR - i_exp;
    at_floor = (k_floor > k_norm);
    k        = at_floor ? ((k_floor > xexp_t'(K_MAX)) ? xexp_t'(K_MAX) : k_floor) : k_norm;
  end

  always_ff @(posedge i_clk) begin
    num1_r    <= i_num;
    amount1_r <= shift_t'(k - xexp_t'(K_MIN));
    sticky1_r <= (xexp_t'(trail) < k - xexp_t'(1));
    exp1_r    <= at_floor ? EXP_FLOOR : i_exp + k_norm;
    zero1_r   <= (i_num == '0);
    mask1_r   <= i_mask;
  end

  // ==========================================================================
  // R2: shift to the window with guard
  // ==========================================================================
  // The value is first placed FRAC_W bits up, so that every shift is a
  // right shift. Bit 0 of the shifted vector is the guard.
  logic signed [WIN_W-1:0] wide;
  // Bits above the window are redundant sign bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WIN_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  frac_t trunc2_r;
  logic  guard2_r;
  logic  sticky2_r;
  xexp_t exp2_r;
  logic  zero2_r;
  logic  mask2_r;

  always_comb begin
    wide    = {num1_r, {FRAC_W{1'b0}}};
    shifted = wide >>> amount1_r;
  end

  always_ff @(posedge i_clk) begin
    trunc2_r  <= shifted[FRAC_W:1];
    guard2_r  <= shifted[0];
    sticky2_r <= sticky1_r;
    exp2_r    <= exp1_r;
    zero2_r   <= zero1_r;
    mask2_r   <= mask1_r;
  end

  // ==========================================================================
  // R3: round, renormalize and saturate
  // ==========================================================================
  // A carry out of the fraction moves one exponent up. A negative value
  // that rounds up to -2^22 is written as -2^23 one exponent lower. The
  // special cases are decoded from the truncated fraction and the round bit
  // in parallel with the increment.
  logic  round_up;
  frac_t rounded;
  logic  carry_out;
  logic  half_neg;
  logic  frac_zero;
  logic  frac_min;
  logic  saturate;
  fi32_t result;

  always_comb begin
    round_up  = guard2_r && (sticky2_r || trunc2_r[0]);
    rounded   = trunc2_r + frac_t'(round_up);
    carry_out = round_up && (trunc2_r == ~FRAC_MIN);
    half_neg  = (exp2_r > EXP_FLOOR) &&
                (round_up ? (trunc2_r == FRAC_HALF_N - frac_t'(1)) : (trunc2_r == FRAC_HALF_N));
    frac_zero = round_up ? (trunc2_r == '1) : (trunc2_r == '0);
    frac_min  = !round_up && (trunc2_r == FRAC_MIN);

    if (carry_out) begin
      saturate = (exp2_r >= EXP_CEIL);
    end else if (half_neg) begin
      saturate = (exp2_r > EXP_CEIL);
    end else begin
      saturate = (exp2_r > EXP_CEIL) || (exp2_r == EXP_CEIL && frac_min);
    end

    if (mask2_r) begin
      result = FI32_MASK;
    end else if (zero2_r || frac_zero) begin
      result = FI32_ZERO;
    end else if (saturate) begin
      result = (trunc2_r[FRAC_W-1] && !carry_out) ? FI32_MAX_NEG : FI32_MAX_POS;
    end else if (carry_out) begin
      result = '{exp: EXP_W'(exp2_r + xexp_t'(1)), frac: FRAC_HALF_P};
    end else if (half_neg) begin
      result = '{exp: EXP_W'(exp2_r - xexp_t'(1)), frac: FRAC_MIN};
    end else begin
      result = '{exp: exp2_r[EXP_W-1:0], frac: rounded};
    end
  end

  // A value that is not the mask code never rounds to it, so the flag of
  // the mask code is the mask input, one stage on
  always_ff @(posedge i_clk) begin
    o_result <= result;
    o_mask   <= mask2_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_mask_flag :
  assert property (@(posedge i_clk) !$isunknown({o_mask, o_result}) |-> o_mask == (o_result == FI32_MASK));
`endif

endmodule
