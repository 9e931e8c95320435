// ============================================================================
// cpr_lut_lane.sv  Table engine lane: reduction, interpolation, rounding
// ============================================================================
module cpr_lut_lane
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_ppa_pkg::*;
  import cpr_lut_pkg::*;
(
  input logic i_clk,

  input fi32_t i_value,
  // Function of the value held in each stage register
  // Stage 3 has no function-dependent logic
  /* verilator lint_off UNUSEDSIGNAL */
  input func_e [5:0]   i_func,
  /* verilator lint_on UNUSEDSIGNAL */
  input lut_tables_t   i_tables,

  output fi32_t o_result
);

  localparam logic [23:0] LOG2E   = 24'd12102203;
  localparam int unsigned SHIFT_W = 49;
  localparam int unsigned NUM_W   = FRAC_W + 17;

  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic signed [NUM_W-1:0]   num_t;

  // ==========================================================================
  // L0: input
  // ==========================================================================
  fi32_t value0_r;

  always_ff @(posedge i_clk) begin
    value0_r <= i_value;
  end

  // ==========================================================================
  // L1: x log2(e), magnitude and leading one, shift operand
  // ==========================================================================
  // One right shifter serves three reductions: the product for exp, the
  // fraction placed 24 bits up for SiLU, and the magnitude placed 24 bits
  // up for the reciprocal and the inverse square root, which the shift by
  // its leading one position plus one normalizes to bit 23.
  logic signed [FRAC_W-1:0] frac0;
  logic signed [EXP_W-1:0]  exp0;
  logic signed [48:0]       product;
  logic [FRAC_W-1:0]        size;
  logic [4:0]               lead;
  logic signed [9:0]        exp_shift;
  logic signed [9:0]        silu_point;
  shift_t                   shift_in;
  logic [5:0]               shift_amt;

  always_comb begin
    frac0   = value0_r.frac;
    exp0    = value0_r.exp;
    product = 49'(frac0) * $signed({1'b0, LOG2E});
    size    = frac0[FRAC_W-1] ? FRAC_W'(-frac0) : FRAC_W'(frac0);

    lead = '0;
    for (int b = 0; b < FRAC_W; b++) begin
      if (size[b]) lead = 5'(b);
    end

    exp_shift  = 10'sd7 - 10'(exp0);
    silu_point = 10'(exp0) + 10'sd12;
    if (silu_point < -10'sd24) silu_point = -10'sd24;
    if (silu_point > 10'sd16) silu_point = 10'sd16;

    case (i_func[0])
      FUNC_EXP: begin
        shift_in  = product;
        shift_amt = (exp_shift < 10'sd0) ? 6'd0 : (exp_shift > 10'sd48) ? 6'd48 : 6'(exp_shift);
      end
      FUNC_SILU: begin
        shift_in  = {frac0[FRAC_W-1], frac0, 24'd0};
        shift_amt = 6'(10'sd24 - silu_point);
      end
      default: begin
        shift_in  = {1'b0, size, 24'd0};
        shift_amt = 6'(lead) + 6'd1;
      end
    endcase
  end

  shift_t                   shift_in1_r;
  logic [5:0]               shift_amt1_r;
  logic signed [FRAC_W-1:0] frac1_r;
  logic signed [EXP_W-1:0]  exp1_r;
  logic [4:0]               lead1_r;
  logic                     mask1_r;

  always_ff @(posedge i_clk) begin
    shift_in1_r  <= shift_in;
    shift_amt1_r <= shift_amt;
    frac1_r      <= frac0;
    exp1_r       <= exp0;
    lead1_r      <= lead;
    mask1_r      <= (value0_r == FI32_MASK);
  end

  // ==========================================================================
  // L2: reduced input, output exponent and special results
  // ==========================================================================
  shift_t            shifted;
  logic signed [32:0] whole;
  logic signed [9:0] mant_exp;
  logic [15:0]       u;
  xexp_t             exp_pre;
  lut_special_e      special;
  logic              negate;
  logic              pass;
  logic              frac_zero;
  logic              frac_neg;

  always_comb begin
    shifted   = shift_in1_r >>> shift_amt1_r;
    whole     = shifted[48:16];
    mant_exp  = 10'(lead1_r) + 10'(exp1_r);
    frac_zero = (frac1_r == '0);
    frac_neg  = frac1_r[FRAC_W-1];
    negate    = 1'b0;
    pass      = 1'b0;
    special   = SPECIAL_NONE;

    case (i_func[1])
      FUNC_EXP: begin
        u       = shifted[15:0];
        exp_pre = xexp_t'(whole[11:0]) - xexp_t'(15);
        if (mask1_r) begin
          special = SPECIAL_ZERO;
        end else if (!frac_zero && exp1_r >= 8'sd8) begin
          special = frac_neg ? SPECIAL_ZERO : SPECIAL_LARGEST;
        end else if (whole > 33'sd150) begin
          special = SPECIAL_LARGEST;
        end else if (whole < -33'sd154) begin
          special = SPECIAL_ZERO;
        end
      end
      FUNC_RECIP: begin
        u       = shifted[22:7];
        exp_pre = -xexp_t'(mant_exp) - xexp_t'(15);
        negate  = frac_neg;
        if (mask1_r) begin
          special = SPECIAL_MASK;
        end else if (frac_zero) begin
          special = SPECIAL_LARGEST;
        end
      end
      FUNC_RSQRT: begin
        u       = {mant_exp[0], shifted[22:8]};
        exp_pre = -(xexp_t'(mant_exp) >>> 1) - xexp_t'(15);
        if (mask1_r) begin
          special = SPECIAL_MASK;
        end else if (frac_zero) begin
          special = SPECIAL_LARGEST;
        end else if (frac_neg) begin
          special = SPECIAL_ZERO;
        end
      end
      default: begin
        u       = {~shifted[15], shifted[14:0]};
        exp_pre = xexp_t'(exp1_r) - xexp_t'(16);
        pass    = (shifted >= shift_t'(1 << 15));
        if (mask1_r) begin
          special = SPECIAL_MASK;
        end else if (shifted < -shift_t'(1 << 15)) begin
          special = SPECIAL_ZERO;
        end
      end
    endcase
  end

  logic [15:0]              u2_r;
  xexp_t                    exp2_r;
  lut_special_e             special2_r;
  logic                     negate2_r;
  logic                     pass2_r;
  logic signed [FRAC_W-1:0] frac2_r;

  always_ff @(posedge i_clk) begin
    u2_r       <= u;
    exp2_r     <= exp_pre;
    special2_r <= special;
    negate2_r  <= negate;
    pass2_r    <= pass;
    frac2_r    <= frac1_r;
  end

  // ==========================================================================
  // L3: table entry and residual knots
  // ==========================================================================
  // t and w are aligned to 14 and 12 bits, so that one product of each
  // serves every shape. The knots of the group are selected first and the
  // two of the cell from them, which keeps the multiplexers small. Knot
  // c + 1 past the last cell is zero.
  logic [4:0]     entry_idx;
  logic [2:0]     cell_idx;
  knot_t [15:0]   row;
  logic [13:0]    t_align;
  logic [11:0]    w_align;
  lut_entry_t     entry;

  always_comb begin
    row = '0;
    case (i_func[2])
      FUNC_EXP: begin
        entry_idx = 5'(ENTRY_BASE[0]) + 5'(u2_r[15:14]);
        cell_idx  = 3'(u2_r[13:12]);
        for (int k = 0; k < 4; k++) row[k] = i_tables.slot[SLOT_BASE[0]+4*u2_r[15]+k];
        t_align   = u2_r[13:0];
        w_align   = u2_r[11:0];
      end
      FUNC_RECIP: begin
        entry_idx = 5'(ENTRY_BASE[1]) + 5'(u2_r[15:14]);
        cell_idx  = 3'(u2_r[13:12]);
        for (int k = 0; k < 4; k++) row[k] = i_tables.slot[SLOT_BASE[1]+4*u2_r[15:14]+k];
        t_align   = u2_r[13:0];
        w_align   = u2_r[11:0];
      end
      FUNC_RSQRT: begin
        entry_idx = 5'(ENTRY_BASE[2]) + 5'(u2_r[15:13]);
        cell_idx  = 3'(u2_r[12]);
        for (int k = 0; k < 2; k++) row[k] = i_tables.slot[SLOT_BASE[2]+2*u2_r[15:13]+k];
        t_align   = {u2_r[12:0], 1'b0};
        w_align   = u2_r[11:0];
      end
      default: begin
        entry_idx = 5'(ENTRY_BASE[3]) + 5'(u2_r[15:12]);
        cell_idx  = u2_r[11:9];
        for (int k = 0; k < 8; k++) row[k] = i_tables.slot[SLOT_BASE[3]+8*u2_r[15:12]+k];
        t_align   = {u2_r[11:0], 2'b0};
        w_align   = {u2_r[8:0], 3'b0};
      end
    endcase
    entry = i_tables.entry[entry_idx];
  end

  lut_entry_t               entry3_r;
  knot_t                    left3_r;
  knot_t                    right3_r;
  logic [13:0]              t3_r;
  logic [11:0]              w3_r;
  xexp_t                    exp3_r;
  lut_special_e             special3_r;
  logic                     negate3_r;
  logic                     pass3_r;
  logic signed [FRAC_W-1:0] frac3_r;

  always_ff @(posedge i_clk) begin
    entry3_r   <= entry;
    left3_r    <= row[cell_idx];
    right3_r   <= row[cell_idx+4'd1];
    t3_r       <= t_align;
    w3_r       <= w_align;
    exp3_r     <= exp2_r;
    special3_r <= special2_r;
    negate3_r  <= negate2_r;
    pass3_r    <= pass2_r;
    frac3_r    <= frac2_r;
  end

  // ==========================================================================
  // L4: slope and residual products
  // ==========================================================================
  logic signed [8:0]        step;
  logic signed [25:0]       line;
  logic signed [20:0]       curve;
  logic signed [25:0]       line4_r;
  logic signed [20:0]       curve4_r;
  logic [15:0]              base4_r;
  knot_t                    left4_r;
  logic [3:0]               scale4_r;
  xexp_t                    exp4_r;
  lut_special_e             special4_r;
  logic                     negate4_r;
  logic                     pass4_r;
  logic signed [FRAC_W-1:0] frac4_r;

  always_comb begin
    step  = 9'(right3_r) - 9'(left3_r);
    line  = $signed(entry3_r.slope) * $signed({1'b0, t3_r});
    curve = step * $signed({1'b0, w3_r});
  end

  always_ff @(posedge i_clk) begin
    line4_r    <= line;
    curve4_r   <= curve;
    base4_r    <= entry3_r.base;
    left4_r    <= left3_r;
    scale4_r   <= entry3_r.scale;
    exp4_r     <= exp3_r;
    special4_r <= special3_r;
    negate4_r  <= negate3_r;
    pass4_r    <= pass3_r;
    frac4_r    <= frac3_r;
  end

  // ==========================================================================
  // L5: base, line and residual with one rounding shift
  // ==========================================================================
  // The sum is taken at 14 fraction bits for every shape, so the base sits
  // at bit 14 and the rounding constant at bit 13.
  logic signed [33:0] line_term;
  logic signed [33:0] curve_term;
  // The table value is bits 29:14, below 2^16 by construction of the tables
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [33:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [21:0] residual;

  always_comb begin
    residual = (22'(left4_r) <<< 12) + 22'(curve4_r);
    case (i_func[4])
      FUNC_EXP:   begin line_term = 34'(line4_r) <<< 3; curve_term = 34'(residual) <<< 3; end
      FUNC_RECIP: begin line_term = 34'(line4_r) <<< 3; curve_term = 34'(residual) <<< 4; end
      FUNC_RSQRT: begin line_term = 34'(line4_r) <<< 2; curve_term = 34'(residual) <<< 3; end
      default:    begin line_term = 34'(line4_r) <<< 5; curve_term = 34'(residual) <<< 8; end
    endcase
    sum = (34'($signed({1'b0, base4_r})) <<< 14) + line_term + curve_term + 34'sd8192;
  end

  logic [16:0]              value5_r;
  xexp_t                    exp5_r;
  lut_special_e             special5_r;
  logic                     negate5_r;
  logic signed [FRAC_W-1:0] frac5_r;

  always_ff @(posedge i_clk) begin
    value5_r   <= pass4_r ? 17'h10000 : {1'b0, sum[29:14]};
    exp5_r     <= pass4_r ? exp4_r : exp4_r - xexp_t'(scale4_r);
    special5_r <= special4_r;
    negate5_r  <= negate4_r;
    frac5_r    <= frac4_r;
  end

  // ==========================================================================
  // L6: SiLU product, sign and special results
  // ==========================================================================
  // Largest is made by the rounding unit's saturation from an exponent far
  // above the FI32 range.
  num_t  num;
  xexp_t num_exp;

  always_comb begin
    num_exp = exp5_r;
    if (i_func[5] == FUNC_SILU) begin
      num = frac5_r * $signed({1'b0, value5_r});
    end else begin
      num = negate5_r ? -NUM_W'(value5_r) : NUM_W'(value5_r);
    end
    if (special5_r == SPECIAL_ZERO) begin
      num = '0;
    end else if (special5_r == SPECIAL_LARGEST) begin
      num     = num_t'(1);
      num_exp = xexp_t'(1023);
    end
  end

  num_t  num6_r;
  xexp_t exp6_r;
  logic  mask6_r;

  always_ff @(posedge i_clk) begin
    num6_r  <= num;
    exp6_r  <= num_exp;
    mask6_r <= (special5_r == SPECIAL_MASK);
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================
  cpr_ppa_fi32_round #(
    .NUM_W(NUM_W)
  ) u_round (
    .i_clk   (i_clk),
    .i_num   (num6_r),
    .i_exp   (exp6_r),
    .i_mask  (mask6_r),
    .o_result(o_result)
  );

endmodule
