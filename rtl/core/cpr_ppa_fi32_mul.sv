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
  localparam int unsigned PART_W = 8;
  localparam int unsigned PARTS = (B_W + PART_W - 1) / PART_W;
  localparam int unsigned TOP_LOW = (PARTS - 1) * PART_W;
  localparam int unsigned TOP_W = B_W - TOP_LOW;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [FRAC_W+PART_W:0] part_t;

  // ==========================================================================
  // M1: partial products
  // ==========================================================================
  // b is cut into bytes, the top one signed and the others unsigned, so that
  // each partial product is a multiplier of 24 x 8 bits.
  part_t [PARTS-1:0] part1_r;
  xexp_t             exp1_r;
  logic              mask1_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PARTS; p++) begin
      if (p == PARTS - 1) begin
        part1_r[p] <= part_t'(i_a * $signed(i_b[TOP_LOW+:TOP_W]));
      end else begin
        part1_r[p] <= part_t'(i_a * $signed({1'b0, i_b[p*PART_W+:PART_W]}));
      end
    end
    exp1_r  <= i_a_exp + i_b_exp;
    mask1_r <= i_mask;
  end

  // ==========================================================================
  // M2: sum of the partial products
  // ==========================================================================
  prod_t prod;
  prod_t prod2_r;
  xexp_t exp2_r;
  logic  mask2_r;

  always_comb begin
    prod = '0;
    for (int p = 0; p < PARTS; p++) begin
      prod = prod + (prod_t'(part1_r[p]) <<< (p * PART_W));
    end
  end

  always_ff @(posedge i_clk) begin
    prod2_r <= prod;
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
