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

  // Input stage: value and bias of the same beat
  input fi32_t i_value,
  input fi32_t i_bias,
  input logic  i_negate,

  // Rescale operand, ADD_LAT cycles after the value, when the multiplier
  // takes it
  input fi32_t i_scale,

  // Rotary and combine, COMB_AT cycles after the input: mode and the MX
  // operands of the lane's pair (t or c, and s)
  input comb_mode_e i_comb_mode,
  input logic       i_comb_second,
  input logic       i_take_hold,
  input logic       i_take_pair,
  input mx_value_t  i_comb_t,
  input mx_value_t  i_comb_s,
  input fi32_t      i_pair,
  input logic       i_pair_mask,
  output fi32_t     o_scaled,
  output logic      o_scaled_mask,

  // Function result, which replaces the rescaled value ahead of combine.
  // It is held one cycle and multiplied from the hold register.
  input logic  i_func_sel,
  input fi32_t i_func_value,

  output fi32_t o_result
);

  localparam int unsigned OP_W = FRAC_W + 1;
  localparam int unsigned CB_W = ELEM_W + 1;
  localparam int unsigned PROD_W = FRAC_W + CB_W;

  typedef logic signed [OP_W-1:0] op_t;
  typedef logic signed [CB_W-1:0] cb_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [$clog2(OP_W)-1:0] op_lead_t;
  typedef logic [$clog2(PROD_W)-1:0] prod_lead_t;

  localparam mx_value_t MX_ONE = '{elem: 8'sd1, exp: 9'sd0};
  localparam mx_value_t MX_ZERO = '{elem: 8'sd0, exp: 9'sd0};

  // ==========================================================================
  // Bias: v + b or v - b
  // ==========================================================================
  // The adder negates b after its first shift. The count of -b differs from
  // that of b by one when b is a power of two: one more for 2^k, one less for
  // -2^k. The power of two is found beside the count, not from it, to keep
  // the count off a longer path: 2^k has one bit set, and -2^k one sign
  // change. A mask code in the vector makes the result the mask code.
  op_t      bias_b;
  op_t      value_a;
  op_t      bias_edges;
  op_lead_t bias_lead;
  logic     bias_pow2;
  op_lead_t bias_b_lead;
  fi32_t    biased;

  assign value_a = op_t'(i_value.frac);
  assign bias_b  = op_t'(i_bias.frac);

  always_comb begin
    bias_edges  = bias_b[OP_W-1] ? (bias_b ^ (bias_b <<< 1)) : bias_b;
    bias_lead   = op_lead_t'(lead_signs(LEAD_MAX_W'(bias_b), OP_W));
    bias_pow2   = $onehot(bias_edges);
    bias_b_lead = bias_lead;
    if (i_negate && bias_pow2) begin
      bias_b_lead = bias_b[OP_W-1] ? bias_lead - op_lead_t'(1) : bias_lead + op_lead_t'(1);
    end
  end

  cpr_ppa_fi32_add u_bias (
    .i_clk     (i_clk),
    .i_a       (value_a),
    .i_a_exp   (xexp_t'(i_value.exp)),
    .i_a_lead  (op_lead_t'(lead_signs(LEAD_MAX_W'(value_a), OP_W))),
    .i_b       (bias_b),
    .i_b_exp   (xexp_t'(i_bias.exp)),
    .i_b_lead  (bias_b_lead),
    .i_b_negate(i_negate),
    .i_mask    ((i_value == FI32_MASK) || (i_bias == FI32_MASK)),
    .o_result  (biased)
  );

  // ==========================================================================
  // Rescale: v x s
  // ==========================================================================
  fi32_t scaled;
  logic  scaled_mask;

  cpr_ppa_fi32_mul u_scale (
    .i_clk   (i_clk),
    .i_a     (biased.frac),
    .i_a_exp (xexp_t'(biased.exp)),
    .i_b     (i_scale.frac),
    .i_b_exp (xexp_t'(i_scale.exp)),
    .i_mask  ((biased == FI32_MASK) || (i_scale == FI32_MASK)),
    .o_result(scaled),
    .o_mask  (scaled_mask)
  );

  assign o_scaled      = scaled;
  assign o_scaled_mask = scaled_mask;

  // ==========================================================================
  // Rotary and combine operands
  // ==========================================================================
  // One 24 x 9 multiplier and one adder serve both stages. Combine is
  // v x t + 0 or v x 1 + t. Rotary takes two cycles a beat: the first
  // product is x c (even lane) or x s (odd lane), the second -y s or y c,
  // and the adder sums them. A pair with a mask code passes unchanged as
  // x x 1 + y x 0 or x x 0 + y x 1.
  fi32_t     y_value;
  logic      pass;
  mx_value_t first_b;
  mx_value_t second_b;
  logic      own_mask;

  // The select changes only while the pipeline is empty, so each lane takes
  // it from its own flop, which keeps the PPA-wide select off the
  // multiplier path
  logic  func_sel_r;

  always_ff @(posedge i_clk) begin
    func_sel_r <= i_func_sel;
  end

  // The mask flags of the rescaled values come registered with them
  logic func_mask_r;

  always_ff @(posedge i_clk) begin
    func_mask_r <= (i_func_value == FI32_MASK);
  end

  assign y_value  = EVEN ? i_pair : scaled;
  assign pass     = scaled_mask || i_pair_mask;
  assign own_mask = func_sel_r ? func_mask_r : scaled_mask;

  always_comb begin
    first_b  = MX_ONE;
    second_b = MX_ZERO;
    case (i_comb_mode)
      COMB_MODE_MUL, COMB_MODE_MUL_FP8: begin
        first_b = i_comb_t;
      end
      COMB_MODE_ADD, COMB_MODE_ADD_FP8: begin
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
  // the beat arrived. -s is formed here, in nine bits. Rotary never runs
  // with a function ahead of combine, so the same register holds the
  // function result.
  fi32_t      y_hold_r;
  mx_value_t  second_hold_r;
  logic       negate_hold_r;
  logic       rot1_r;
  logic       mask1_r;
  fi32_t      mul_a;
  cb_t        mul_b;
  op_exp_t    mul_b_exp;

  always_ff @(posedge i_clk) begin
    y_hold_r      <= func_sel_r ? i_func_value : y_value;
    second_hold_r <= second_b;
    negate_hold_r <= EVEN && (i_comb_mode == COMB_MODE_ROT) && !pass;
  end

  // The selects of a come one-hot from registers of their own, because
  // the multiplier leaves no time for a decode in front of it
  logic take_scaled;

  assign take_scaled = !i_take_hold && !i_take_pair;

  always_comb begin
    mul_a = ({FI32_W{i_take_hold}} & y_hold_r) | ({FI32_W{i_take_pair}} & i_pair) |
            ({FI32_W{take_scaled}} & scaled);
    if (i_comb_second) begin
      mul_b     = negate_hold_r ? -cb_t'(second_hold_r.elem) : cb_t'(second_hold_r.elem);
      mul_b_exp = second_hold_r.exp;
    end else begin
      mul_b     = cb_t'(first_b.elem);
      mul_b_exp = first_b.exp;
    end
  end

  // The operands are registered before the product, because the selects
  // and the multiplier do not fit one stage. The product is formed as two
  // halves of a, 12 x 9 bits each, and summed in the next stage with a
  // split carry. Its leading sign count is taken there too, so that the
  // adder's first stage only shifts. Each half takes b from a register of
  // its own, because one register driving both halves misses the clock.
  localparam int unsigned A_LOW_W = FRAC_W / 2;
  localparam int unsigned HALF_W = FRAC_W - A_LOW_W + CB_W;
  localparam int unsigned SPLIT_W = HALF_W / 2;

  typedef logic signed [HALF_W:0] half_t;
  typedef logic signed [HALF_W-1:0] upper_t;

  logic signed [FRAC_W-1:0] op_a_r;
  (* keep *) cb_t op_b_low_r;
  (* keep *) cb_t op_b_high_r;
  xexp_t      op_exp_r;
  half_t      low1_r;
  upper_t     high1_r;
  xexp_t      prod1_exp_r;
  upper_t     upper_add;
  logic [SPLIT_W:0] upper_low;
  logic [HALF_W-SPLIT_W-1:0] upper_high;
  logic [HALF_W-SPLIT_W-1:0] upper_high_inc;
  prod_t      prod1;
  prod_t      prod2_r;
  xexp_t      prod2_exp_r;
  prod_lead_t prod2_lead_r;
  prod_t      prod3_r;
  xexp_t      prod3_exp_r;
  prod_lead_t prod3_lead_r;

  always_comb begin
    upper_add      = upper_t'(low1_r >>> A_LOW_W);
    upper_low      = (SPLIT_W + 1)'(high1_r[SPLIT_W-1:0]) + (SPLIT_W + 1)'(upper_add[SPLIT_W-1:0]);
    upper_high     = high1_r[HALF_W-1:SPLIT_W] + upper_add[HALF_W-1:SPLIT_W];
    upper_high_inc = high1_r[HALF_W-1:SPLIT_W] + upper_add[HALF_W-1:SPLIT_W] +
                     (HALF_W - SPLIT_W)'(1);
    prod1 = prod_t'({upper_low[SPLIT_W] ? upper_high_inc : upper_high, upper_low[SPLIT_W-1:0],
                     low1_r[A_LOW_W-1:0]});
  end

  always_ff @(posedge i_clk) begin
    op_a_r       <= mul_a.frac;
    op_b_low_r   <= mul_b;
    op_b_high_r  <= mul_b;
    op_exp_r     <= xexp_t'(mul_a.exp) + xexp_t'(mul_b_exp);
    low1_r       <= half_t'($signed({1'b0, op_a_r[A_LOW_W-1:0]}) * op_b_low_r);
    high1_r      <= upper_t'($signed(op_a_r[FRAC_W-1:A_LOW_W]) * op_b_high_r);
    prod1_exp_r  <= op_exp_r;
    prod2_r      <= prod1;
    prod2_exp_r  <= prod1_exp_r;
    prod2_lead_r <= prod_lead_t'(lead_signs(LEAD_MAX_W'(prod1), PROD_W));
    prod3_r      <= prod2_r;
    prod3_exp_r  <= prod2_exp_r;
    prod3_lead_r <= prod2_lead_r;
  end

  // Addend of a combine add, or the second product of a rotary beat
  mx_value_t  addend_r[4];
  logic       rot_r   [4];
  logic       mask_r  [4];
  prod_t      add_b;
  xexp_t      add_b_exp;
  prod_lead_t add_b_lead;

  always_ff @(posedge i_clk) begin
    addend_r[0] <= second_b;
    rot_r[0]    <= (i_comb_mode == COMB_MODE_ROT);
    mask_r[0]   <= own_mask;
    for (int s = 1; s < 4; s++) begin
      addend_r[s] <= addend_r[s-1];
      rot_r[s]    <= rot_r[s-1];
      mask_r[s]   <= mask_r[s-1];
    end
  end

  assign rot1_r  = rot_r[3];
  assign mask1_r = mask_r[3];

  always_comb begin
    if (rot1_r) begin
      add_b      = prod2_r;
      add_b_exp  = prod2_exp_r;
      add_b_lead = prod2_lead_r;
    end else begin
      add_b      = prod_t'(addend_r[3].elem);
      add_b_exp  = xexp_t'(addend_r[3].exp);
      add_b_lead = prod_lead_t'(lead_signs(LEAD_MAX_W'(add_b), PROD_W));
    end
  end

  // ==========================================================================
  // Rotary and combine sum
  // ==========================================================================
  cpr_ppa_fi32_add #(
    .OP_W       (PROD_W),
    .GAP_DECODED(1'b1)
  ) u_comb (
    .i_clk   (i_clk),
    .i_a     (prod3_r),
    .i_a_exp (prod3_exp_r),
    .i_a_lead(prod3_lead_r),
    .i_b     (add_b),
    .i_b_exp (add_b_exp),
    .i_b_lead(add_b_lead),
    .i_b_negate(1'b0),
    .i_mask  (mask1_r),
    .o_result(o_result)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_take_onehot :
  assert property (@(posedge i_clk) $onehot0({i_take_hold, i_take_pair}));

  a_take_first :
  assert property (@(posedge i_clk)
    !$isunknown({i_comb_second, i_comb_mode, func_sel_r}) && !i_comb_second |->
      i_take_hold == (func_sel_r && i_comb_mode != COMB_MODE_ROT) &&
      i_take_pair == (!EVEN && i_comb_mode == COMB_MODE_ROT));

  a_bias_lead :
  assert property (@(posedge i_clk)
    i_bias != FI32_MASK && bias_b != '0 |->
      bias_b_lead == op_lead_t'(lead_signs(LEAD_MAX_W'(i_negate ? op_t'(-bias_b) : bias_b), OP_W)));
`endif

endmodule
