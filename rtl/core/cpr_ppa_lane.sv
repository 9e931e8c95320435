// ============================================================================
// cpr_ppa_lane.sv  PPA lane: bias, rescale, rotary and combine
// ============================================================================
module cpr_ppa_lane
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_ppa_pkg::*;
#(
  // Even lanes hold x of a rotary pair, odd lanes y
  parameter bit EVEN = 1'b1
) (
  input logic i_clk,

  // Input stage: value, bias and the rescale operand of the same beat
  input fi32_t i_value,
  input fi32_t i_bias,
  input logic  i_negate,
  input fi32_t i_scale,

  // Rotary and combine, COMB_AT cycles after the input: mode and the MX
  // operands of the lane's pair (t or c, and s)
  input comb_mode_e i_comb_mode,
  input logic       i_comb_second,
  input mx_value_t  i_comb_t,
  input mx_value_t  i_comb_s,
  input fi32_t      i_pair,
  output fi32_t     o_scaled,

  output fi32_t o_result
);

  localparam int unsigned OP_W = FRAC_W + 1;
  localparam int unsigned CB_W = ELEM_W + 1;
  localparam int unsigned PROD_W = FRAC_W + CB_W;

  typedef logic signed [OP_W-1:0] op_t;
  typedef logic signed [CB_W-1:0] cb_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  localparam mx_value_t MX_ONE = '{elem: 8'sd1, exp: 8'sd0};
  localparam mx_value_t MX_ZERO = '{elem: 8'sd0, exp: 8'sd0};

  // ==========================================================================
  // Bias: v + b or v - b
  // ==========================================================================
  // The negation of b is exact in 25 bits. A mask code in the vector makes
  // the result the mask code.
  op_t   bias_b;
  fi32_t biased;

  assign bias_b = i_negate ? -op_t'(i_bias.frac) : op_t'(i_bias.frac);

  cpr_ppa_fi32_add u_bias (
    .i_clk   (i_clk),
    .i_a     (op_t'(i_value.frac)),
    .i_a_exp (xexp_t'(i_value.exp)),
    .i_b     (bias_b),
    .i_b_exp (xexp_t'(i_bias.exp)),
    .i_mask  ((i_value == FI32_MASK) || (i_bias == FI32_MASK)),
    .o_result(biased)
  );

  // ==========================================================================
  // Rescale: v x s
  // ==========================================================================
  fi32_t scale_r[ADD_LAT];
  fi32_t scaled;

  always_ff @(posedge i_clk) begin
    scale_r[0] <= i_scale;
    for (int s = 1; s < ADD_LAT; s++) begin
      scale_r[s] <= scale_r[s-1];
    end
  end

  cpr_ppa_fi32_mul u_scale (
    .i_clk   (i_clk),
    .i_a     (biased.frac),
    .i_a_exp (xexp_t'(biased.exp)),
    .i_b     (scale_r[ADD_LAT-1].frac),
    .i_b_exp (xexp_t'(scale_r[ADD_LAT-1].exp)),
    .i_mask  ((biased == FI32_MASK) || (scale_r[ADD_LAT-1] == FI32_MASK)),
    .o_result(scaled)
  );

  assign o_scaled = scaled;

  // ==========================================================================
  // Rotary and combine operands
  // ==========================================================================
  // One 24 x 9 multiplier and one adder serve both stages. Combine is
  // v x t + 0 or v x 1 + t. Rotary takes two cycles a beat: the first
  // product is x c (even lane) or x s (odd lane), the second -y s or y c,
  // and the adder sums them. A pair with a mask code passes unchanged as
  // x x 1 + y x 0 or x x 0 + y x 1.
  fi32_t     x_value;
  fi32_t     y_value;
  logic      pass;
  mx_value_t first_b;
  mx_value_t second_b;
  logic      own_mask;

  assign x_value  = EVEN ? scaled : i_pair;
  assign y_value  = EVEN ? i_pair : scaled;
  assign pass     = (x_value == FI32_MASK) || (y_value == FI32_MASK);
  assign own_mask = (scaled == FI32_MASK);

  always_comb begin
    first_b  = MX_ONE;
    second_b = MX_ZERO;
    case (i_comb_mode)
      COMB_MODE_MUL: begin
        first_b = i_comb_t;
      end
      COMB_MODE_ADD: begin
        second_b = i_comb_t;
      end
      COMB_MODE_ROT: begin
        if (pass) begin
          first_b  = EVEN ? MX_ONE : MX_ZERO;
          second_b = EVEN ? MX_ZERO : MX_ONE;
        end else if (EVEN) begin
          first_b  = i_comb_t;
          second_b = i_comb_s;
        end else begin
          first_b  = i_comb_s;
          second_b = i_comb_t;
        end
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Rotary and combine product
  // ==========================================================================
  // The second rotary product uses y and its operand, held from the cycle
  // the beat arrived. -s is formed here, in nine bits.
  fi32_t      y_hold_r;
  mx_value_t  second_hold_r;
  logic       negate_hold_r;
  comb_mode_e mode1_r;
  logic       mask1_r;
  fi32_t      mul_a;
  cb_t        mul_b;
  bexp_t      mul_b_exp;

  always_ff @(posedge i_clk) begin
    y_hold_r      <= y_value;
    second_hold_r <= second_b;
    negate_hold_r <= EVEN && (i_comb_mode == COMB_MODE_ROT) && !pass;
  end

  always_comb begin
    if (i_comb_second) begin
      mul_a     = y_hold_r;
      mul_b     = negate_hold_r ? -cb_t'(second_hold_r.elem) : cb_t'(second_hold_r.elem);
      mul_b_exp = second_hold_r.exp;
    end else begin
      mul_a     = (i_comb_mode == COMB_MODE_ROT) ? x_value : scaled;
      mul_b     = cb_t'(first_b.elem);
      mul_b_exp = first_b.exp;
    end
  end

  logic signed [FRAC_W+CB_W-1:0] prod1_r;
  xexp_t                         prod1_exp_r;
  prod_t                         prod2_r;
  xexp_t                         prod2_exp_r;
  prod_t                         prod3_r;
  xexp_t                         prod3_exp_r;

  always_ff @(posedge i_clk) begin
    prod1_r     <= mul_a.frac * mul_b;
    prod1_exp_r <= xexp_t'(mul_a.exp) + xexp_t'(mul_b_exp);
    prod2_r     <= prod1_r;
    prod2_exp_r <= prod1_exp_r;
    prod3_r     <= prod2_r;
    prod3_exp_r <= prod2_exp_r;
  end

  // Addend of a combine add, or the second product of a rotary beat
  mx_value_t  addend_r[3];
  comb_mode_e mode_r  [3];
  logic       mask_r  [3];
  prod_t      add_b;
  xexp_t      add_b_exp;

  always_ff @(posedge i_clk) begin
    addend_r[0] <= second_b;
    mode_r[0]   <= i_comb_mode;
    mask_r[0]   <= own_mask;
    for (int s = 1; s < 3; s++) begin
      addend_r[s] <= addend_r[s-1];
      mode_r[s]   <= mode_r[s-1];
      mask_r[s]   <= mask_r[s-1];
    end
  end

  assign mode1_r = mode_r[2];
  assign mask1_r = mask_r[2];

  always_comb begin
    if (mode1_r == COMB_MODE_ROT) begin
      add_b     = prod2_r;
      add_b_exp = prod2_exp_r;
    end else begin
      add_b     = prod_t'(addend_r[2].elem);
      add_b_exp = xexp_t'(addend_r[2].exp);
    end
  end

  // ==========================================================================
  // Rotary and combine sum
  // ==========================================================================
  cpr_ppa_fi32_add #(
    .OP_W(PROD_W)
  ) u_comb (
    .i_clk   (i_clk),
    .i_a     (prod3_r),
    .i_a_exp (prod3_exp_r),
    .i_b     (add_b),
    .i_b_exp (add_b_exp),
    .i_mask  (mask1_r),
    .o_result(o_result)
  );

endmodule
