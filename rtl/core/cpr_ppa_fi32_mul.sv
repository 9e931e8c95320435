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

  output fi32_t o_result,
  output logic  o_mask
);

  localparam int unsigned PROD_W = FRAC_W + B_W;
  localparam int unsigned PART_W = 8;
  localparam int unsigned PARTS = (B_W + PART_W - 1) / PART_W;
  localparam int unsigned TOP_LOW = (PARTS - 1) * PART_W;
  localparam int unsigned TOP_W = B_W - TOP_LOW;

  localparam int unsigned A_LOW_W = FRAC_W / 2;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [FRAC_W-A_LOW_W+PART_W+1:0] part_t;
  typedef logic signed [PART_W:0] byte_t;

  // ==========================================================================
  // M1: partial products
  // ==========================================================================
  // b is cut into bytes, the top one signed and the others unsigned, and a
  // into halves, the low one unsigned. Each partial product is a multiplier
  // of 12 x 8 bits, short enough for one stage.
  logic signed [A_LOW_W:0]        a_low;
  logic signed [FRAC_W-A_LOW_W-1:0] a_high;
  byte_t       [PARTS-1:0]        b_part;
  part_t       [PARTS-1:0][1:0]   part1_r;
  xexp_t                          exp1_r;
  logic                           mask1_r;

  always_comb begin
    a_low  = $signed({1'b0, i_a[A_LOW_W-1:0]});
    a_high = i_a[FRAC_W-1:A_LOW_W];
    for (int p = 0; p < PARTS; p++) begin
      if (p == PARTS - 1) begin
        b_part[p] = byte_t'($signed(i_b[TOP_LOW+:TOP_W]));
      end else begin
        b_part[p] = $signed({1'b0, i_b[p*PART_W+:PART_W]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PARTS; p++) begin
      part1_r[p][0] <= part_t'(a_low * b_part[p]);
      part1_r[p][1] <= part_t'(a_high * b_part[p]);
    end
    exp1_r  <= i_a_exp + i_b_exp;
    mask1_r <= i_mask;
  end

  // ==========================================================================
  // M2: sum of the partial products
  // ==========================================================================
  // The partial products are reduced to two vectors, whose sum is formed in
  // three parts, the upper two for either carry into them. The part sums
  // carry keep, because synthesis otherwise joins the selects back into one
  // carry chain over all 48 bits.
  localparam int unsigned PART_SUM_W = (PROD_W + 2) / 3;
  localparam int unsigned TOP_SUM_W = PROD_W - 2 * PART_SUM_W;

  typedef logic [PART_SUM_W:0] part_sum_t;
  typedef logic [TOP_SUM_W-1:0] top_sum_t;

  prod_t                sum_vec;
  prod_t                carry_vec;
  prod_t                carry_next;
  prod_t                term;
  (* keep *) part_sum_t low_sum;
  (* keep *) part_sum_t mid_sum;
  (* keep *) part_sum_t mid_sum_inc;
  (* keep *) top_sum_t  top_sum;
  (* keep *) top_sum_t  top_sum_inc;
  part_sum_t            mid_sel;
  prod_t                prod2_r;
  xexp_t                exp2_r;
  logic                 mask2_r;

  always_comb begin
    sum_vec   = '0;
    carry_vec = '0;
    for (int t = 0; t < 2 * PARTS; t++) begin
      term       = prod_t'(part1_r[t/2][t%2]) <<< ((t / 2) * PART_W + (t % 2) * A_LOW_W);
      carry_next = ((sum_vec & carry_vec) | (sum_vec & term) | (carry_vec & term)) << 1;
      sum_vec    = sum_vec ^ carry_vec ^ term;
      carry_vec  = carry_next;
    end

    low_sum     = part_sum_t'(sum_vec[0+:PART_SUM_W]) + part_sum_t'(carry_vec[0+:PART_SUM_W]);
    mid_sum     = part_sum_t'(sum_vec[PART_SUM_W+:PART_SUM_W]) +
                  part_sum_t'(carry_vec[PART_SUM_W+:PART_SUM_W]);
    mid_sum_inc = part_sum_t'(sum_vec[PART_SUM_W+:PART_SUM_W]) +
                  part_sum_t'(carry_vec[PART_SUM_W+:PART_SUM_W]) + part_sum_t'(1);
    top_sum     = sum_vec[PROD_W-1:2*PART_SUM_W] + carry_vec[PROD_W-1:2*PART_SUM_W];
    top_sum_inc = sum_vec[PROD_W-1:2*PART_SUM_W] + carry_vec[PROD_W-1:2*PART_SUM_W] +
                  top_sum_t'(1);
    mid_sel     = low_sum[PART_SUM_W] ? mid_sum_inc : mid_sum;
  end

  always_ff @(posedge i_clk) begin
    prod2_r <= {mid_sel[PART_SUM_W] ? top_sum_inc : top_sum, mid_sel[PART_SUM_W-1:0],
                low_sum[PART_SUM_W-1:0]};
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
    .o_result(o_result),
    .o_mask  (o_mask)
  );

endmodule
