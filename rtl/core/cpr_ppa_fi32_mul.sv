// ============================================================================
// cpr_ppa_fi32_mul.sv  Exact product rounded to FI32
// ============================================================================
module cpr_ppa_fi32_mul
  import cpr_pkg::*;
  import cpr_ppa_pkg::*;
#(
  parameter int unsigned B_W = FRAC_W
) (
  input logic i_clk,

  // a x 2^a_exp times b x 2^b_exp, or the mask code
  input logic signed [FRAC_W-1:0] i_a,
  input xexp_t                    i_a_exp,
  input logic signed [   B_W-1:0] i_b,
  input xexp_t                    i_b_exp,
  input logic                     i_mask,

  output fi32_t o_result
);

  localparam int unsigned PROD_W = FRAC_W + B_W;
  localparam int unsigned LOW_W = B_W / 2;
  localparam int unsigned HIGH_W = B_W - LOW_W;

  typedef logic signed [PROD_W-1:0] prod_t;

  // ==========================================================================
  // M1: two partial products
  // ==========================================================================
  // The low half of b is taken unsigned and the high half signed, so that
  // each half is a multiplier of about 24 x 12 bits.
  logic signed [FRAC_W+LOW_W:0]    low1_r;
  logic signed [FRAC_W+HIGH_W-1:0] high1_r;
  xexp_t                           exp1_r;
  logic                            mask1_r;

  always_ff @(posedge i_clk) begin
    low1_r  <= i_a * $signed({1'b0, i_b[LOW_W-1:0]});
    high1_r <= i_a * $signed(i_b[B_W-1:LOW_W]);
    exp1_r  <= i_a_exp + i_b_exp;
    mask1_r <= i_mask;
  end

  // ==========================================================================
  // M2: sum of the partial products
  // ==========================================================================
  prod_t prod2_r;
  xexp_t exp2_r;
  logic  mask2_r;

  always_ff @(posedge i_clk) begin
    prod2_r <= prod_t'(low1_r) + (prod_t'(high1_r) <<< LOW_W);
    exp2_r  <= exp1_r;
    mask2_r <= mask1_r;
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================
  cpr_ppa_fi32_round #(
    .NUM_W(PROD_W)
  ) u_round (
    .i_clk   (i_clk),
    .i_num   (prod2_r),
    .i_exp   (exp2_r),
    .i_mask  (mask2_r),
    .o_result(o_result)
  );

endmodule
