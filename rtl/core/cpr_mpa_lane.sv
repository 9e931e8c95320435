// ============================================================================
// cpr_mpa_lane.sv  One exact block dot product lane
// ============================================================================
module cpr_mpa_lane
  import cpr_pkg::*;
(
  input logic i_clk,

  input elem_t   [BLOCK-1:0] i_stream,
  input elem_t   [BLOCK-1:0] i_stat,
  input op_exp_t             i_stream_exp,
  input op_exp_t             i_stat_exp,

  output dot_t     o_dot,
  output dot_exp_t o_exp
);

  localparam int unsigned PROD_W = 2 * ELEM_W;
  localparam int unsigned SUM1_W = PROD_W + 2;
  localparam int unsigned SUM2_W = SUM1_W + 2;
  localparam int unsigned NUM1 = (BLOCK + 3) / 4;
  localparam int unsigned NUM2 = (NUM1 + 3) / 4;

  if (NUM2 > 2) begin : g_size_check
    $error("cpr_mpa_lane final add takes at most two partial sums");
  end

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM1_W-1:0] sum1_t;
  typedef logic signed [SUM2_W-1:0] sum2_t;

  // ==========================================================================
  // Multiply
  // ==========================================================================
  prod_t    [BLOCK-1:0] prod_r;
  dot_exp_t             exp_mul_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < BLOCK; e++) begin
      prod_r[e] <= prod_t'(i_stream[e]) * prod_t'(i_stat[e]);
    end
    exp_mul_r <= dot_exp_t'(i_stream_exp) + dot_exp_t'(i_stat_exp);
  end

  // ==========================================================================
  // Compression, two levels of four-input balanced trees
  // ==========================================================================
  sum1_t    [NUM1-1:0] sum1_r;
  sum2_t    [NUM2-1:0] sum2_r;
  dot_exp_t            exp_sum1_r;
  dot_exp_t            exp_sum2_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM1; g++) begin
      sum1_t pair0;
      sum1_t pair1;
      pair0 = ((4 * g) < BLOCK ? sum1_t'(prod_r[(4*g)%BLOCK]) : '0) +
              ((4 * g + 1) < BLOCK ? sum1_t'(prod_r[(4*g+1)%BLOCK]) : '0);
      pair1 = ((4 * g + 2) < BLOCK ? sum1_t'(prod_r[(4*g+2)%BLOCK]) : '0) +
              ((4 * g + 3) < BLOCK ? sum1_t'(prod_r[(4*g+3)%BLOCK]) : '0);
      sum1_r[g] <= pair0 + pair1;
    end
    exp_sum1_r <= exp_mul_r;
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM2; h++) begin
      sum2_t pair0;
      sum2_t pair1;
      pair0 = ((4 * h) < NUM1 ? sum2_t'(sum1_r[(4*h)%NUM1]) : '0) +
              ((4 * h + 1) < NUM1 ? sum2_t'(sum1_r[(4*h+1)%NUM1]) : '0);
      pair1 = ((4 * h + 2) < NUM1 ? sum2_t'(sum1_r[(4*h+2)%NUM1]) : '0) +
              ((4 * h + 3) < NUM1 ? sum2_t'(sum1_r[(4*h+3)%NUM1]) : '0);
      sum2_r[h] <= pair0 + pair1;
    end
    exp_sum2_r <= exp_sum1_r;
  end

  // ==========================================================================
  // Final add
  // ==========================================================================
  dot_t     dot_r;
  dot_exp_t exp_r;

  always_ff @(posedge i_clk) begin
    if (NUM2 > 1) begin
      dot_r <= dot_t'(sum2_r[0]) + dot_t'(sum2_r[NUM2-1]);
    end else begin
      dot_r <= dot_t'(sum2_r[0]);
    end
    exp_r <= exp_sum2_r;
  end

  assign o_dot = dot_r;
  assign o_exp = exp_r;

endmodule
