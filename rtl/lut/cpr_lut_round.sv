// ============================================================================
// cpr_lut_round.sv  Table engine result to FI32 in two stages
// ============================================================================
module cpr_lut_round
  import cpr_pkg::*;
  import cpr_ppa_pkg::*;
#(
  parameter int unsigned NUM_W = 40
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
  // The window is the 24-bit fraction at exponent e, the smallest one at or
  // above -128 that holds the value. k = e - exp is the right shift that
  // brings the value to it, negative for a left shift. The value is placed
  // FRAC_W bits up in a vector of WIN_W bits, so that the shift by
  // k - K_MIN is always to the right.
  localparam int unsigned WIN_W   = NUM_W + FRAC_W;
  localparam int unsigned AMOUNT_W = $clog2(WIN_W + 1);
  localparam int signed   K_MIN   = 1 - int'(FRAC_W);
  localparam int signed   K_MAX   = int'(NUM_W) + 1;
  localparam int signed   K_TOP   = int'(NUM_W) - int'(FRAC_W);

  typedef logic signed [NUM_W-1:0]  num_t;
  typedef logic [AMOUNT_W-1:0]      amount_t;
  typedef logic signed [FRAC_W-1:0] frac_t;

  localparam frac_t FRAC_MIN    = {1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam frac_t FRAC_HALF_N = {2'b11, {(FRAC_W - 2) {1'b0}}};
  localparam frac_t FRAC_HALF_P = {2'b01, {(FRAC_W - 2) {1'b0}}};
  localparam xexp_t EXP_FLOOR   = xexp_t'(FI32_EXP_MIN);
  localparam xexp_t EXP_CEIL    = xexp_t'(FI32_EXP_MAX);

  // ==========================================================================
  // R1: leading sign bits, trailing zeros, shift amount
  // ==========================================================================
  // k is the larger of K_TOP - lead (the value's own window) and
  // -128 - exp (the floor window), and at most K_MAX. The floor term is
  // taken as a shift amount, limited to the range that can win.
  lead_t   lead;
  lead_t   trail;
  xexp_t   floor_k;
  amount_t floor_amount;
  amount_t amount;

  always_comb begin
    lead    = lead_signs(LEAD_MAX_W'(i_num), NUM_W);
    trail   = trail_count(LEAD_MAX_W'(i_num), NUM_W);
    floor_k = EXP_FLOOR - i_exp;
    if (floor_k > xexp_t'(K_MAX)) begin
      floor_amount = amount_t'(K_MAX - K_MIN);
    end else if (floor_k < xexp_t'(K_MIN)) begin
      floor_amount = '0;
    end else begin
      floor_amount = amount_t'(floor_k - xexp_t'(K_MIN));
    end
    amount = amount_t'(K_TOP - K_MIN) - amount_t'(lead);
    if (floor_amount > amount) amount = floor_amount;
  end

  num_t    num1_r;
  amount_t amount1_r;
  amount_t trail1_r;
  lead_t   lead1_r;
  xexp_t   top1_r;
  logic    zero1_r;
  logic    mask1_r;

  always_ff @(posedge i_clk) begin
    num1_r    <= i_num;
    amount1_r <= amount;
    trail1_r  <= amount_t'(trail) + amount_t'(FRAC_W);
    lead1_r   <= lead;
    top1_r    <= i_exp + xexp_t'(K_TOP);
    zero1_r   <= (i_num == '0);
    mask1_r   <= i_mask;
  end

  // ==========================================================================
  // R2: shift to the window, round, renormalize and saturate
  // ==========================================================================
  // Bit 0 of the shifted vector is the guard. The sticky bit is set when a
  // one lies below it, that is when the trailing zeros are fewer than
  // k - 1, compared here with both sides moved by FRAC_W. A carry out of
  // the fraction moves one exponent up. A negative value that rounds up to
  // -2^22 is written as -2^23 one exponent lower. The special cases are
  // decoded from the truncated fraction and the round bit in parallel with
  // the increment.
  logic signed [WIN_W-1:0] wide;
  // Bits above the window are redundant sign bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WIN_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  frac_t trunc;
  logic  guard;
  logic  sticky;
  xexp_t top_exp;
  xexp_t res_exp;
  logic  round_up;
  frac_t rounded;
  logic  carry_out;
  logic  half_neg;
  logic  frac_zero;
  logic  frac_min;
  logic  saturate;
  fi32_t result;

  always_comb begin
    wide    = {num1_r, {FRAC_W{1'b0}}};
    shifted = wide >>> amount1_r;
    trunc   = shifted[FRAC_W:1];
    guard   = shifted[0];
    sticky  = (trail1_r < amount1_r);
    top_exp = top1_r - xexp_t'(lead1_r);
    res_exp = (top_exp < EXP_FLOOR) ? EXP_FLOOR : top_exp;

    round_up  = guard && (sticky || trunc[0]);
    rounded   = trunc + frac_t'(round_up);
    carry_out = round_up && (trunc == ~FRAC_MIN);
    half_neg  = (res_exp > EXP_FLOOR) &&
                (round_up ? (trunc == FRAC_HALF_N - frac_t'(1)) : (trunc == FRAC_HALF_N));
    frac_zero = round_up ? (trunc == '1) : (trunc == '0);
    frac_min  = !round_up && (trunc == FRAC_MIN);

    if (carry_out) begin
      saturate = (res_exp >= EXP_CEIL);
    end else if (half_neg) begin
      saturate = (res_exp > EXP_CEIL);
    end else begin
      saturate = (res_exp > EXP_CEIL) || (res_exp == EXP_CEIL && frac_min);
    end

    if (mask1_r) begin
      result = FI32_MASK;
    end else if (zero1_r || frac_zero) begin
      result = FI32_ZERO;
    end else if (saturate) begin
      result = (trunc[FRAC_W-1] && !carry_out) ? FI32_MAX_NEG : FI32_MAX_POS;
    end else if (carry_out) begin
      result = '{exp: EXP_W'(res_exp + xexp_t'(1)), frac: FRAC_HALF_P};
    end else if (half_neg) begin
      result = '{exp: EXP_W'(res_exp - xexp_t'(1)), frac: FRAC_MIN};
    end else begin
      result = '{exp: res_exp[EXP_W-1:0], frac: rounded};
    end
  end

  always_ff @(posedge i_clk) begin
    o_result <= result;
  end

endmodule
