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
  // Function of the value held in stage registers 0 to 2
  input func_e [LUT_READ_AT:0] i_func,
  // Table entries and knots of the function in stage register 2
  input lut_view_t     i_view,

  output fi32_t o_result
);

  // Carry-save rows, wide enough for both products, and as many as the
  // output product has: one a bit of the table value, and a constant row
  localparam int unsigned ROW_W    = 2 * FRAC_W;
  localparam int unsigned SUM_ROWS = LUT_BASE_W + 1;

  // The shift operand holds a row with its sign above, and the output
  // product a table value times an FI32 fraction
  localparam int unsigned SHIFT_W = ROW_W + 1;
  localparam int unsigned NUM_W   = FRAC_W + LUT_BASE_W;

  // Split of the two long additions between stages
  localparam int unsigned EXP_LOW_W = 22;
  localparam int unsigned NUM_LOW_W = 24;

  // Output exponents from the reduction on are below 2^8 in magnitude,
  // except Largest, which is carried as 2^255
  localparam int unsigned LEXP_W = EXP_W + 1;

  // Sums of an FI32 exponent with a shift or a leading one position, the
  // leading one position of an FI32 fraction, and a right shift amount
  localparam int unsigned EXP_SUM_W   = EXP_W + 2;
  localparam int unsigned LEAD_W      = $clog2(FRAC_W);
  localparam int unsigned SHIFT_AMT_W = $clog2(SHIFT_W);

  // The right shift takes a one-hot step of 16 bits, then the low bits of
  // the amount
  localparam int unsigned FINE_W   = 4;
  localparam int unsigned COARSE_N = 1 << (SHIFT_AMT_W - FINE_W);

  // The shifted operand has LUT_U_W fraction bits, the reduced input u, and
  // the whole part above them
  localparam int unsigned WHOLE_W = SHIFT_W - LUT_U_W;

  // Slope times t, and the residual: two knots weighted by 2^12 - w and w,
  // which stays within the range of one knot times 2^12
  localparam int unsigned LINE_W = LUT_SLOPE_W + LUT_T_W;
  localparam int unsigned RES_W  = KNOT_W + LUT_W_W;

  // The slope product in two parts, by the low and the high half of t,
  // each shifted by 0, 1 or 3 toward its place in the sum
  localparam int unsigned PART_T_W = LUT_T_W / 2;
  localparam int unsigned PART_W   = LUT_SLOPE_W + PART_T_W + 1;
  localparam int unsigned TERM_W   = PART_W + 3;

  // The sum of base, line and residual, wide enough for the wider product
  // at the largest of the shifts, 8
  localparam int unsigned SUM_W = LINE_W + 8;

  // One-hot selects of one of three choices, the last when no bit is set
  localparam int unsigned SEL_W = 2;

  // One-hot shape of the group and cell index, SiLU's for any function
  // other than the first three
  localparam int unsigned SHAPE_N     = 4;
  localparam int unsigned SHAPE_EXP   = 0;
  localparam int unsigned SHAPE_RECIP = 1;
  localparam int unsigned SHAPE_RSQRT = 2;
  localparam int unsigned SHAPE_SILU  = 3;

  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic signed [LEXP_W-1:0]  lexp_t;
  typedef logic signed [NUM_W-1:0]   num_t;
  typedef logic [ROW_W-1:0]          row_t;
  typedef row_t [SUM_ROWS-1:0]       rows_t;
  typedef row_t [1:0]                pair_t;

  // L = 12,102,203 (2^23 log2 e) in signed digits, 2^24 - 2^22 - 2^19 +
  // 2^15 + 2^13 + 2^11 + 2^9 + 2^6 - 2^2 - 1, which takes ten rows instead
  // of thirteen. 2^23 is the weight of an FI32 fraction's top bit, and L
  // has one digit more than the fraction.
  localparam int unsigned LOG2E_W = FRAC_W + 1;

  localparam logic [LOG2E_W-1:0] LOG2E_PLUS  = LOG2E_W'('h100aa40);
  localparam logic [LOG2E_W-1:0] LOG2E_MINUS = LOG2E_W'('h0480005);

  // A signed 24-bit row F x 2^k is added as {~F[23], F[22:0]} x 2^k and a
  // row -F x 2^k as {F[23], ~F[22:0]} x 2^k. The -2^(23+k), and the 2^k of
  // each negative row, that this leaves are summed into one constant row.
  // A row of the output product whose multiplier bit is zero is 2^(23+k).
  localparam row_t EXP_CONST  = row_t'(-(ROW_W'(LOG2E_PLUS | LOG2E_MINUS) << 23) +
                                       ROW_W'(LOG2E_MINUS));
  localparam row_t SILU_CONST = row_t'(-(ROW_W'((1 << LUT_BASE_W) - 1) << 23));
  localparam int unsigned EXP_ROWS = $countones(LOG2E_PLUS | LOG2E_MINUS) + 1;

  // ==========================================================================
  // Carry-save reduction
  // ==========================================================================
  // Rows are reduced by full adders, three to two, until two are left.
  // The final additions are split between stages by hand, because a
  // ripple-carry adder across a product does not fit one stage.
  function automatic pair_t compress(rows_t rows, int unsigned count);
    rows_t       next;
    int unsigned left;
    left = count;
    for (int level = 0; level < 6; level++) begin
      if (left > 2) begin
        next = '0;
        for (int g = 0; g < SUM_ROWS / 3; g++) begin
          if (3 * g + 2 < left) begin
            next[2*g]   = rows[3*g] ^ rows[3*g+1] ^ rows[3*g+2];
            next[2*g+1] = ((rows[3*g] & rows[3*g+1]) | (rows[3*g] & rows[3*g+2]) |
                           (rows[3*g+1] & rows[3*g+2])) << 1;
          end
        end
        for (int r = 0; r < 2; r++) begin
          if (r < left % 3) next[2*(left/3)+r] = rows[3*(left/3)+r];
        end
        rows = next;
        left = 2 * (left / 3) + left % 3;
      end
    end
    return rows[1:0];
  endfunction

  // ==========================================================================
  // L0: input
  // ==========================================================================
  fi32_t value0_r;

  always_ff @(posedge i_clk) begin
    value0_r <= i_value;
  end

  // ==========================================================================
  // L1: rows of x log2(e), lower sum, magnitude and leading one
  // ==========================================================================
  // One right shifter in L3 serves three reductions: the product for exp,
  // the fraction placed 24 bits up for SiLU, and the magnitude placed 24
  // bits up for the reciprocal and the inverse square root. The shift by
  // the leading one position plus 8 (reciprocal) or 9 (inverse square root)
  // puts the bits below the leading one at the top of u, as for exp and
  // SiLU, so that u needs no select by function ahead of the table index.
  // The other operands pass in the upper sum row with zero below.
  logic signed [FRAC_W-1:0]    frac0;
  logic signed [EXP_W-1:0]     exp0;
  rows_t                       exp_rows;
  pair_t                       exp_sum;
  logic [EXP_LOW_W:0]          exp_low;
  logic [FRAC_W-1:0]           size;
  logic [LEAD_W-1:0]           lead;
  logic signed [EXP_SUM_W-1:0] exp_shift;
  logic signed [EXP_SUM_W-1:0] silu_point;
  shift_t                      operand;
  logic [SHIFT_AMT_W-1:0]      shift_amt;

  always_comb begin
    frac0 = value0_r.frac;
    exp0  = value0_r.exp;
    size  = frac0[FRAC_W-1] ? FRAC_W'(-frac0) : FRAC_W'(frac0);

    exp_rows = '0;
    exp_rows[EXP_ROWS-1] = EXP_CONST;
    for (int b = 0, r = 0; b < LOG2E_W; b++) begin
      if (LOG2E_PLUS[b]) begin
        exp_rows[r] = row_t'({~frac0[FRAC_W-1], frac0[FRAC_W-2:0]}) << b;
        r++;
      end else if (LOG2E_MINUS[b]) begin
        exp_rows[r] = row_t'({frac0[FRAC_W-1], ~frac0[FRAC_W-2:0]}) << b;
        r++;
      end
    end
    exp_sum = compress(exp_rows, EXP_ROWS);
    exp_low = (EXP_LOW_W+1)'(exp_sum[0][EXP_LOW_W-1:0]) + (EXP_LOW_W+1)'(exp_sum[1][EXP_LOW_W-1:0]);

    lead = '0;
    for (int b = 0; b < FRAC_W; b++) begin
      if (size[b]) lead = LEAD_W'(b);
    end

    exp_shift  = EXP_SUM_W'(7) - EXP_SUM_W'(exp0);
    silu_point = EXP_SUM_W'(exp0) + EXP_SUM_W'(12);
    if (silu_point < -EXP_SUM_W'(24)) silu_point = -EXP_SUM_W'(24);
    if (silu_point > EXP_SUM_W'(16)) silu_point = EXP_SUM_W'(16);

    case (i_func[0])
      FUNC_EXP: begin
        operand   = '0;
        shift_amt = (exp_shift < EXP_SUM_W'(0)) ? SHIFT_AMT_W'(0) :
                    (exp_shift > EXP_SUM_W'(48)) ? SHIFT_AMT_W'(48) : SHIFT_AMT_W'(exp_shift);
      end
      FUNC_SILU: begin
        operand   = {frac0[FRAC_W-1], frac0, FRAC_W'(0)};
        shift_amt = SHIFT_AMT_W'(EXP_SUM_W'(24) - silu_point);
      end
      FUNC_RECIP: begin
        operand   = {1'b0, size, FRAC_W'(0)};
        shift_amt = SHIFT_AMT_W'(lead) + SHIFT_AMT_W'(8);
      end
      FUNC_RSQRT: begin
        operand   = {1'b0, size, FRAC_W'(0)};
        shift_amt = SHIFT_AMT_W'(lead) + SHIFT_AMT_W'(9);
      end
      default: begin
        operand   = {1'b0, size, FRAC_W'(0)};
        shift_amt = SHIFT_AMT_W'(lead) + SHIFT_AMT_W'(1);
      end
    endcase
  end

  localparam int unsigned EXP_HIGH_W = ROW_W - EXP_LOW_W;

  logic [EXP_LOW_W-1:0]     low1_r;
  logic                     carry1_r;
  logic [EXP_HIGH_W-1:0]    high_sum1_r;
  logic [EXP_HIGH_W-1:0]    high_carry1_r;
  logic                     top1_r;
  logic [SHIFT_AMT_W-1:0]   shift_amt1_r;
  logic                     frac_zero1_r;
  logic                     frac_neg1_r;
  logic signed [EXP_W-1:0]  exp1_r;
  logic [LEAD_W-1:0]        lead1_r;
  logic                     mask1_r;

  always_ff @(posedge i_clk) begin
    if (i_func[0] == FUNC_EXP) begin
      low1_r        <= exp_low[EXP_LOW_W-1:0];
      carry1_r      <= exp_low[EXP_LOW_W];
      high_sum1_r   <= exp_sum[0][ROW_W-1:EXP_LOW_W];
      high_carry1_r <= exp_sum[1][ROW_W-1:EXP_LOW_W];
    end else begin
      low1_r        <= operand[EXP_LOW_W-1:0];
      carry1_r      <= 1'b0;
      high_sum1_r   <= operand[ROW_W-1:EXP_LOW_W];
      high_carry1_r <= '0;
    end
    top1_r       <= operand[SHIFT_W-1];
    shift_amt1_r <= shift_amt;
    frac_zero1_r <= (frac0 == '0);
    frac_neg1_r  <= frac0[FRAC_W-1];
    exp1_r       <= exp0;
    lead1_r      <= lead;
    mask1_r      <= (value0_r == FI32_MASK);
  end

  // ==========================================================================
  // L2: upper sum, shift operand
  // ==========================================================================
  // The product is below 2^47 in magnitude, so its bit 47 is the sign.
  logic [EXP_HIGH_W-1:0] high;

  always_comb begin
    high = high_sum1_r + high_carry1_r + EXP_HIGH_W'(carry1_r);
  end

  shift_t                   shift_in2_r;
  logic [COARSE_N-1:0]      coarse_sel2_r;
  logic [FINE_W-1:0]        fine_amt2_r;
  logic [SHAPE_N-1:0]       shape2_r;
  logic                     frac_zero2_r;
  logic                     frac_neg2_r;
  logic signed [EXP_W-1:0]  exp2_r;
  logic [LEAD_W-1:0]        lead2_r;
  logic                     mask2_r;

  always_ff @(posedge i_clk) begin
    shift_in2_r   <= {(i_func[1] == FUNC_EXP) ? high[EXP_HIGH_W-1] : top1_r, high, low1_r};
    coarse_sel2_r <= COARSE_N'(1) << shift_amt1_r[SHIFT_AMT_W-1:FINE_W];
    fine_amt2_r   <= shift_amt1_r[FINE_W-1:0];
    frac_zero2_r  <= frac_zero1_r;
    frac_neg2_r   <= frac_neg1_r;
    exp2_r        <= exp1_r;
    lead2_r       <= lead1_r;
    mask2_r       <= mask1_r;

    shape2_r[SHAPE_EXP]   <= (i_func[1] == FUNC_EXP);
    shape2_r[SHAPE_RECIP] <= (i_func[1] == FUNC_RECIP);
    shape2_r[SHAPE_RSQRT] <= (i_func[1] == FUNC_RSQRT);
    shape2_r[SHAPE_SILU]  <= !(i_func[1] inside {FUNC_EXP, FUNC_RECIP, FUNC_RSQRT});
  end

  // ==========================================================================
  // L3: reduced input, table entry and residual knots, special results
  // ==========================================================================
  // The output product takes x for SiLU, whose fraction is still in the
  // shift operand, and the sign for the others. t is aligned to 14 bits so
  // that one product serves every shape, and w to 12 bits for the residual
  // product, each from the bits of u that the shape leaves. The view of the
  // tables holds the entries and the residual groups of the function from
  // place 0, the knots of a group in a row of eight. The cell selects two of
  // them, and knot c + 1 past the last cell is zero.
  shift_t                      step;
  shift_t                      coarse;
  shift_t                      shifted;
  logic signed [WHOLE_W-1:0]   whole;
  logic signed [EXP_SUM_W-1:0] mant_exp;
  logic [LUT_U_W-1:0]          u;
  lexp_t                       exp_pre;
  lut_special_e                special;
  logic                        pass;
  logic                        frac_zero;
  logic                        frac_neg;
  logic [FRAC_W-1:0]           factor;
  logic [ENTRY_IDX_W-1:0]      entry_idx;
  logic [GROUP_IDX_W-1:0]      group_idx;
  logic [CELL_IDX_W-1:0]       cell_idx;
  knot_t [VIEW_STRIDE:0]       row;
  logic [LUT_T_W-1:0]          t_align;
  logic [LUT_W_W-1:0]          w_align;
  lut_entry_t                  entry;

  always_comb begin
    // Each step is shifted in its own statement, because inside the mask
    // with the unsigned select the shift would turn logical.
    coarse = '0;
    for (int k = 0; k < COARSE_N; k++) begin
      step   = shift_in2_r >>> (k << FINE_W);
      coarse = coarse | (step & {SHIFT_W{coarse_sel2_r[k]}});
    end
    shifted   = coarse >>> fine_amt2_r;
    whole     = shifted[SHIFT_W-1:LUT_U_W];
    mant_exp  = EXP_SUM_W'(lead2_r) + EXP_SUM_W'(exp2_r);
    frac_zero = frac_zero2_r;
    frac_neg  = frac_neg2_r;
    pass      = 1'b0;
    special   = SPECIAL_NONE;

    factor = FRAC_W'(1);
    case (i_func[2])
      FUNC_EXP: begin
        u       = shifted[15:0];
        exp_pre = lexp_t'(whole) - lexp_t'(15);
        if (mask2_r) begin
          special = SPECIAL_ZERO;
        end else if (!frac_zero && exp2_r >= EXP_W'(8)) begin
          special = frac_neg ? SPECIAL_ZERO : SPECIAL_LARGEST;
        end else if (whole > WHOLE_W'(150)) begin
          special = SPECIAL_LARGEST;
        end else if (whole < -WHOLE_W'(154)) begin
          special = SPECIAL_ZERO;
        end
      end
      FUNC_RECIP: begin
        u       = shifted[15:0];
        exp_pre = -lexp_t'(mant_exp) - lexp_t'(15);
        if (frac_neg) factor = FRAC_W'(-1);
        if (mask2_r) begin
          special = SPECIAL_MASK;
        end else if (frac_zero) begin
          special = SPECIAL_LARGEST;
        end
      end
      FUNC_RSQRT: begin
        u       = {mant_exp[0], shifted[14:0]};
        exp_pre = -lexp_t'(mant_exp >>> 1) - lexp_t'(15);
        if (mask2_r) begin
          special = SPECIAL_MASK;
        end else if (frac_zero) begin
          special = SPECIAL_LARGEST;
        end else if (frac_neg) begin
          special = SPECIAL_ZERO;
        end
      end
      default: begin
        u       = {~shifted[15], shifted[14:0]};
        exp_pre = lexp_t'(exp2_r) - lexp_t'(16);
        factor  = shift_in2_r[SHIFT_W-2:FRAC_W];
        pass    = (shifted >= shift_t'(1 << 15));
        if (mask2_r) begin
          special = SPECIAL_MASK;
        end else if (shifted < -shift_t'(1 << 15)) begin
          special = SPECIAL_ZERO;
        end
      end
    endcase

    case (i_func[2])
      FUNC_EXP: begin
        entry_idx = ENTRY_IDX_W'(u[15:14]);
        t_align   = u[13:0];
        w_align   = u[11:0];
      end
      FUNC_RECIP: begin
        entry_idx = ENTRY_IDX_W'(u[15:14]);
        t_align   = u[13:0];
        w_align   = u[11:0];
      end
      FUNC_RSQRT: begin
        entry_idx = ENTRY_IDX_W'(u[15:13]);
        t_align   = {u[12:0], 1'b0};
        w_align   = u[11:0];
      end
      default: begin
        entry_idx = u[15:12];
        t_align   = {u[11:0], 2'b0};
        w_align   = {u[8:0], 3'b0};
      end
    endcase

    // Group and cell straight from the shifter, selected by the shape
    // decoded in L2, so that no compare of the function stands ahead of
    // the knot select
    group_idx = ({GROUP_IDX_W{shape2_r[SHAPE_EXP]}} & GROUP_IDX_W'(shifted[15])) |
                ({GROUP_IDX_W{shape2_r[SHAPE_RECIP]}} & GROUP_IDX_W'(shifted[15:14])) |
                ({GROUP_IDX_W{shape2_r[SHAPE_RSQRT]}} &
                 GROUP_IDX_W'({mant_exp[0], shifted[14:13]})) |
                ({GROUP_IDX_W{shape2_r[SHAPE_SILU]}} & {~shifted[15], shifted[14:12]});
    cell_idx  = ({CELL_IDX_W{shape2_r[SHAPE_EXP] | shape2_r[SHAPE_RECIP]}} &
                 CELL_IDX_W'(shifted[13:12])) |
                ({CELL_IDX_W{shape2_r[SHAPE_RSQRT]}} & CELL_IDX_W'(shifted[12])) |
                ({CELL_IDX_W{shape2_r[SHAPE_SILU]}} & shifted[11:9]);

    entry = i_view.entry[entry_idx];
    row   = {knot_t'(0), i_view.knot[group_idx], knot_t'(0)};
  end

  lut_entry_t               entry3_r;
  knot_t                    left3_r;
  knot_t                    right3_r;
  logic [LUT_T_W-1:0]       t3_r;
  logic [LUT_W_W-1:0]       w3_r;
  lexp_t                    exp3_r;
  lut_special_e             special3_r;
  logic                     pass3_r;
  logic signed [FRAC_W-1:0] factor3_r;
  func_e                    func3_r;

  // The lane keeps its own copy of the function from here on, for the
  // shift selects of L5. w is registered aligned, so that no select of the
  // function stands ahead of the residual products: the copies are the
  // same in every lane, and the full-size synthesis joins them into one
  // flop that drives all eight lanes.
  always_ff @(posedge i_clk) begin
    entry3_r   <= entry;
    left3_r    <= row[cell_idx];
    right3_r   <= row[cell_idx+(CELL_IDX_W+1)'(1)];
    t3_r       <= t_align;
    w3_r       <= w_align;
    exp3_r     <= exp_pre;
    special3_r <= special;
    pass3_r    <= pass;
    factor3_r  <= factor;
    func3_r    <= i_func[2];
  end

  // ==========================================================================
  // L4: slope and residual products, output factor
  // ==========================================================================
  // w is aligned to 12 bits. The residual r0 x 2^12 + (r1 - r0) x w is
  // formed as r1 x w + r0 x ~w + r0, so that no subtraction stands ahead
  // of the product rows. The residual equals r0 x (2^12 - w) + r1 x w,
  // which lies between r0 x 2^12 and r1 x 2^12 and so fits RES_W bits, and
  // a term that wraps at that width leaves the sum exact. The factor of
  // Largest is 1, which the rounding unit saturates from the exponent 255,
  // far above the FI32 range.
  logic signed [PART_W-1:0] line_low;
  logic signed [PART_W-1:0] line_high;
  logic [SEL_W-1:0]         line_sel;
  logic signed [TERM_W-1:0] low_term;
  logic signed [TERM_W-1:0] high_term;
  logic signed [RES_W-1:0]  residual;
  logic signed [TERM_W-1:0] low_term4_r;
  logic signed [TERM_W-1:0] high_term4_r;
  logic signed [RES_W-1:0]  residual4_r;
  logic [LUT_BASE_W-1:0]    base4_r;
  logic [LUT_SCALE_W-1:0]   scale4_r;
  lexp_t                    exp4_r;
  lut_special_e             special4_r;
  logic                     pass4_r;
  logic signed [FRAC_W-1:0] factor4_r;
  // Each lane keeps its own curve select. The lanes hold the same function,
  // and one joined register drove the stage-5 products of all eight.
  (* keep *) logic [SEL_W-1:0] curve_sel4_r;

  always_comb begin
    line_low  = $signed(entry3_r.slope) * $signed({1'b0, t3_r[PART_T_W-1:0]});
    line_high = $signed(entry3_r.slope) * $signed({1'b0, t3_r[LUT_T_W-1:PART_T_W]});
    residual  = right3_r * $signed({1'b0, w3_r}) + left3_r * $signed({1'b0, ~w3_r}) +
                RES_W'(left3_r);

    // Shift of the line by 2 or 3, else 5, taken here where the parts
    // arrive early, so that no select stands ahead of the sum in L5
    line_sel = {func3_r inside {FUNC_EXP, FUNC_RECIP}, func3_r == FUNC_RSQRT};
    if (line_sel[0]) begin
      low_term  = TERM_W'(line_low);
      high_term = TERM_W'(line_high);
    end else if (line_sel[1]) begin
      low_term  = TERM_W'(line_low) <<< 1;
      high_term = TERM_W'(line_high) <<< 1;
    end else begin
      low_term  = TERM_W'(line_low) <<< 3;
      high_term = TERM_W'(line_high) <<< 3;
    end
  end

  always_ff @(posedge i_clk) begin
    low_term4_r  <= low_term;
    high_term4_r <= high_term;
    residual4_r  <= residual;
    base4_r      <= entry3_r.base;
    scale4_r     <= entry3_r.scale;
    exp4_r       <= exp3_r;
    special4_r   <= special3_r;
    pass4_r      <= pass3_r;
    factor4_r    <= (special3_r == SPECIAL_LARGEST) ? FRAC_W'(1) : factor3_r;
    // Shift of the residual as a one-hot select: by 3 or 4, else 8 (SiLU)
    curve_sel4_r <= {func3_r == FUNC_RECIP, func3_r inside {FUNC_EXP, FUNC_RSQRT}};
  end

  // ==========================================================================
  // L5: base, line and residual with one rounding shift
  // ==========================================================================
  // The sum is taken at 14 fraction bits for every shape, so the base sits
  // at bit 14 and the rounding constant at bit 13. SiLU of x at or above 8
  // passes x itself as x times 1.
  logic signed [SUM_W-1:0] line_term;
  logic signed [SUM_W-1:0] curve_term;
  // The table value is bits 29:14, below 2^16 by construction of the tables
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LUT_BASE_W-1:0]   value;
  lexp_t                   value_exp;

  always_comb begin
    // The selects are one-hot or zero while a value is valid. They are
    // datapath flops without reset, so no unique check is placed on them.
    line_term = (SUM_W'(low_term4_r) <<< 2) + (SUM_W'(high_term4_r) <<< (2 + PART_T_W));
    if (curve_sel4_r[0]) begin
      curve_term = SUM_W'(residual4_r) <<< 3;
    end else if (curve_sel4_r[1]) begin
      curve_term = SUM_W'(residual4_r) <<< 4;
    end else begin
      curve_term = SUM_W'(residual4_r) <<< 8;
    end
    sum = (SUM_W'($signed({1'b0, base4_r})) <<< 14) + line_term + curve_term + SUM_W'(8192);

    value     = sum[29:14];
    value_exp = exp4_r - lexp_t'(scale4_r);
    if (special4_r == SPECIAL_ZERO) begin
      value = '0;
    end else if (special4_r == SPECIAL_LARGEST) begin
      value     = LUT_BASE_W'(1);
      value_exp = lexp_t'(255);
    end else if (pass4_r) begin
      value     = LUT_BASE_W'(1);
      value_exp = exp4_r + lexp_t'(16);
    end
  end

  logic [LUT_BASE_W-1:0]    value5_r;
  lexp_t                    exp5_r;
  logic                     mask5_r;
  logic signed [FRAC_W-1:0] factor5_r;

  always_ff @(posedge i_clk) begin
    value5_r  <= value;
    exp5_r    <= value_exp;
    mask5_r   <= (special4_r == SPECIAL_MASK);
    factor5_r <= factor4_r;
  end

  // ==========================================================================
  // L6: rows of the output product, lower sum
  // ==========================================================================
  localparam int unsigned NUM_HIGH_W = NUM_W - NUM_LOW_W;

  rows_t              num_rows;
  pair_t              num_sum;
  logic [NUM_LOW_W:0] num_low;

  always_comb begin
    num_rows = '0;
    for (int b = 0; b < LUT_BASE_W; b++) begin
      num_rows[b] = row_t'({~(value5_r[b] & factor5_r[FRAC_W-1]),
                            value5_r[b] ? factor5_r[FRAC_W-2:0] : (FRAC_W-1)'(0)}) << b;
    end
    num_rows[LUT_BASE_W] = SILU_CONST;
    num_sum = compress(num_rows, SUM_ROWS);
    num_low = (NUM_LOW_W+1)'(num_sum[0][NUM_LOW_W-1:0]) + (NUM_LOW_W+1)'(num_sum[1][NUM_LOW_W-1:0]);
  end

  logic [NUM_LOW_W-1:0]  num_low6_r;
  logic                  num_carry6_r;
  logic [NUM_HIGH_W-1:0] num_sum6_r;
  logic [NUM_HIGH_W-1:0] num_high_carry6_r;
  lexp_t                 exp6_r;
  logic                  mask6_r;

  always_ff @(posedge i_clk) begin
    num_low6_r        <= num_low[NUM_LOW_W-1:0];
    num_carry6_r      <= num_low[NUM_LOW_W];
    num_sum6_r        <= num_sum[0][NUM_W-1:NUM_LOW_W];
    num_high_carry6_r <= num_sum[1][NUM_W-1:NUM_LOW_W];
    exp6_r            <= exp5_r;
    mask6_r           <= mask5_r;
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================
  // The upper sum of the product is added in the first stage of the
  // rounding unit, ahead of its leading sign count.
  num_t num;

  always_comb begin
    num = {num_sum6_r + num_high_carry6_r + NUM_HIGH_W'(num_carry6_r), num_low6_r};
  end

  cpr_lut_round #(
    .NUM_W(NUM_W)
  ) u_round (
    .i_clk   (i_clk),
    .i_num   (num),
    .i_exp   (xexp_t'(exp6_r)),
    .i_mask  (mask6_r),
    .o_result(o_result)
  );

endmodule
