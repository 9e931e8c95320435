// ============================================================================
// cpr_red_word.sv  Reduction of one gbuf word to a row candidate
// ============================================================================
module cpr_red_word
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_ppa_pkg::*;
  import cpr_red_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Command settings, stable while a command runs
  input reduce_e i_kind,
  input logic    i_fi32,
  input logic    i_fp8,
  input logic    i_masked,

  // Words in read order
  input logic  i_valid,
  input logic  i_exp_word,
  input cls_t  i_cls,
  input word_t i_data,

  output logic  o_valid,
  output cand_t o_cand,

  output logic o_busy
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // Elements take their values in S1. A sum adds them in groups of four
  // (S2) and the rest (S3), a maximum compares groups of eight (S2) and the
  // rest (S3). FI32 lanes are keyed in S1 and compared in pairs after.
  localparam int unsigned N2     = BLOCK / 4;
  localparam int unsigned M2     = BLOCK / 8;
  localparam int unsigned N3     = 8;
  localparam int unsigned M3     = 4;
  localparam int unsigned P2_W   = 2 * ELEM_W + 2;
  localparam int unsigned K2     = (FI32_PER_WORD + 1) / 2;
  localparam int unsigned K3     = (K2 + 1) / 2;
  localparam int unsigned S1_W   = WORD_W;
  localparam int unsigned S2_W   = (N2 * P2_W > K2 * KEY_W) ? N2 * P2_W : K2 * KEY_W;

  typedef logic signed [P2_W-1:0] p2_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  // A maximum compares elements and NONE on one bit more than an element
  typedef logic signed [ELEM_W:0] mx_t;

  // An element left out of a maximum
  localparam mx_t NONE = mx_t'(-2 * (2 ** (ELEM_W - 1)));
  // Largest magnitude on the grid of an MXFP8 block, 1.875 x 2^6
  localparam int E4M3_GRID_MAX = 120;

  // Balanced trees
  function automatic mx_t max2(mx_t low, mx_t high);
    return (low > high) ? low : high;
  endfunction

  function automatic mx_t max4(mx_t value[4]);
    return max2(max2(value[0], value[1]), max2(value[2], value[3]));
  endfunction

  function automatic sum_t sum8_wide(p2_t value[N3]);
    return ((sum_t'(value[0]) + sum_t'(value[1])) + (sum_t'(value[2]) + sum_t'(value[3]))) +
           ((sum_t'(value[4]) + sum_t'(value[5])) + (sum_t'(value[6]) + sum_t'(value[7])));
  endfunction

  if (N2 > N3 || M2 > M3) begin : g_unsupported
    $error("cpr_red_word: blocks of at most 32 elements");
  end

  logic is_max;
  logic is_sq;
  logic fp8_grid;

  assign is_max   = (i_kind == RED_MAX);
  assign is_sq    = (i_kind == RED_SUMSQ);
  assign fp8_grid = i_fp8 && !is_max;

  // ==========================================================================
  // S0: input word, exponents and FI32 shifts
  // ==========================================================================
  // The normalizing shift of each FI32 lane and the largest binade of an
  // MXFP8 block are found here, so that S1 only shifts and rounds.
  typedef logic [ADD_LEAD_W-1:0] shift_t;

  function automatic shift_t norm_shift(fi32_t value);
    lead_t          lead;
    logic [EXP_W:0] room;
    lead = lead_signs(LEAD_MAX_W'($signed(value.frac)), FRAC_W);
    room = (EXP_W + 1)'($signed(value.exp)) + (EXP_W + 1)'(2 ** (EXP_W - 1));
    return ((EXP_W + 1)'(lead) < room) ? shift_t'(lead) : shift_t'(room);
  endfunction

  logic                     v0_r;
  cls_t                     cls0_r;
  word_t                    data0_r;
  word_t                    exps_r;
  shift_t                   shift0_r [FI32_PER_WORD];
  logic [FI32_PER_WORD-1:0] mask0_r;
  logic [FI32_PER_WORD-1:0] zero0_r;
  e4m3_binade_t             top0_r;
  logic                     live0_r;

  e4m3_binade_t             top;
  logic                     live;

  cpr_fp8_top u_top (
    .i_word  (i_data),
    .i_masked(i_masked),
    .o_top   (top),
    .o_live  (live)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v0_r <= 1'b0;
    end else begin
      v0_r <= i_valid && !i_exp_word;
    end
  end

  always_ff @(posedge i_clk) begin
    cls0_r  <= i_cls;
    data0_r <= i_data;
    top0_r  <= top;
    live0_r <= live;
    if (i_valid && i_exp_word) begin
      exps_r <= i_data;
    end
    for (int l = 0; l < int'(FI32_PER_WORD); l++) begin
      fi32_t value;
      value       = i_data[l*FI32_W+:FI32_W];
      shift0_r[l] <= norm_shift(value);
      mask0_r[l]  <= (value == FI32_MASK);
      zero0_r[l]  <= (value.frac == '0);
    end
  end

  // ==========================================================================
  // S1: element values, or FI32 keys
  // ==========================================================================
  // The exponent word of the next tile can arrive in this cycle at the
  // earliest, so the row's exponent byte is still in the register. An
  // MXFP8 block of a sum is taken onto the integer grid of the array, and
  // an MXFP8 maximum compares its codes in the order of their values.
  logic [S1_W-1:0] part1;
  logic            v1_r;
  cls_t            cls1_r;
  op_exp_t         exp1_r;
  logic [S1_W-1:0] part1_r;

  key_t              lane_key [FI32_PER_WORD];
  elem_t [BLOCK-1:0] grid_elem;
  exp_adj_t          grid_adjust;
  elem_t             elem [BLOCK];
  bexp_t             row_exp;

  cpr_fp8_round u_round (
    .i_word  (data0_r),
    .i_masked(i_masked),
    .i_top   (top0_r),
    .i_live  (live0_r),
    .o_elem  (grid_elem),
    .o_adjust(grid_adjust)
  );

  assign row_exp = exps_r[cls0_r.row*EXP_W+:EXP_W];

  always_comb begin
    for (int i = 0; i < int'(BLOCK); i++) begin
      logic [ELEM_W-1:0] code;
      code = data0_r[i*ELEM_W+:ELEM_W];
      if (fp8_grid) begin
        elem[i] = grid_elem[i];
      end else if (i_fp8) begin
        elem[i] = elem_t'(e4m3_order_code(code));
      end else begin
        elem[i] = elem_t'(code);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < int'(FI32_PER_WORD); l++) begin
      fi32_t value;
      fi32_t normal;
      value       = data0_r[l*FI32_W+:FI32_W];
      normal.frac = value.frac <<< shift0_r[l];
      normal.exp  = value.exp - EXP_W'(shift0_r[l]);
      if (mask0_r[l]) begin
        lane_key[l] = KEY_MASK;
      end else if (zero0_r[l]) begin
        lane_key[l] = KEY_ZERO;
      end else begin
        lane_key[l] = key_of(normal);
      end
    end
  end

  always_comb begin
    part1 = '0;
    if (i_fi32) begin
      for (int l = 0; l < int'(FI32_PER_WORD); l++) begin
        part1[l*KEY_W+:KEY_W] = lane_key[l];
      end
    end else begin
      for (int i = 0; i < int'(BLOCK); i++) begin
        part1[i*ELEM_W+:ELEM_W] = elem[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
    end else begin
      v1_r <= v0_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cls1_r  <= cls0_r;
    exp1_r  <= fp8_grid ? op_exp_t'(row_exp) + op_exp_t'(grid_adjust) : op_exp_t'(row_exp);
    part1_r <= part1;
  end

  // ==========================================================================
  // S2: groups of four or eight elements
  // ==========================================================================
  // A group of four squares or elements is one sum, so that synthesis can
  // take it as one adder tree.
  logic [S2_W-1:0] part2;
  logic            v2_r;
  cls_t            cls2_r;
  op_exp_t         exp2_r;
  logic [S2_W-1:0] part2_r;

  key_t group_key [K2];
  p2_t  group_sum [N2];
  mx_t  group_max [M2];

  always_comb begin
    mx_t   value [BLOCK];
    elem_t term  [BLOCK];
    for (int i = 0; i < int'(BLOCK); i++) begin
      elem_t m;
      logic  left_out;
      // A grid element is at most 120 in magnitude, so a masked MXFP8
      // element reaches the sums only as the zero that the grid gives it
      m         = elem_t'(part1_r[i*ELEM_W+:ELEM_W]);
      left_out  = i_masked && (m == elem_t'(-128));
      value[i]  = left_out ? NONE : mx_t'(m);
      term[i]   = left_out ? '0 : m;
    end
    for (int g = 0; g < int'(N2); g++) begin
      group_sum[g] = '0;
      for (int q = 0; q < 4; q++) begin
        group_sum[g] = group_sum[g] + (is_sq ? p2_t'(term[4*g+q]) * p2_t'(term[4*g+q]) :
                                              p2_t'(term[4*g+q]));
      end
    end
    for (int g = 0; g < int'(M2); g++) begin
      mx_t best [4];
      for (int q = 0; q < 4; q++) begin
        best[q] = max2(value[8*g+2*q], value[8*g+2*q+1]);
      end
      group_max[g] = max4(best);
    end
  end

  always_comb begin
    for (int g = 0; g < int'(K2); g++) begin
      key_t key [2];
      for (int q = 0; q < 2; q++) begin
        key[q] = KEY_MASK;
        if (2 * g + q < int'(FI32_PER_WORD)) begin
          key[q] = part1_r[(2*g+q)*KEY_W+:KEY_W];
        end
      end
      group_key[g] = key_max(key[0], key[1]);
    end
  end

  always_comb begin
    part2 = '0;
    if (i_fi32) begin
      for (int g = 0; g < int'(K2); g++) begin
        part2[g*KEY_W+:KEY_W] = group_key[g];
      end
    end else if (is_max) begin
      for (int g = 0; g < int'(M2); g++) begin
        part2[g*P2_W+:P2_W] = P2_W'(group_max[g]);
      end
    end else begin
      for (int g = 0; g < int'(N2); g++) begin
        part2[g*P2_W+:P2_W] = group_sum[g];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v2_r <= 1'b0;
    end else begin
      v2_r <= v1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cls2_r  <= cls1_r;
    exp2_r  <= exp1_r;
    part2_r <= part2;
  end

  // ==========================================================================
  // S3: the whole word
  // ==========================================================================
  // An MXFP8 maximum leaves with the exponent of its significand in place of
  // the block exponent, which takes that adder off the key path of S4.
  logic    v3_r;
  cls_t    cls3_r;
  op_exp_t exp3_r;
  sum_t    total3_r;
  key_t    key3_r [K3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_r <= 1'b0;
    end else begin
      v3_r <= v2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_t              acc;
    p2_t               total [N3];
    mx_t               best  [M3];
    logic [ELEM_W-1:0] code;
    for (int g = 0; g < int'(K3); g++) begin
      key3_r[g] <= (2 * g + 1 < int'(K2)) ?
          key_max(part2_r[2*g*KEY_W+:KEY_W], part2_r[(2*g+1)*KEY_W+:KEY_W]) :
          part2_r[2*g*KEY_W+:KEY_W];
    end
    for (int g = 0; g < int'(N3); g++) begin
      total[g] = (g < int'(N2)) ? p2_t'($signed(part2_r[g*P2_W+:P2_W])) : '0;
    end
    for (int g = 0; g < int'(M3); g++) begin
      best[g] = (g < int'(M2)) ? mx_t'($signed(part2_r[g*P2_W+:ELEM_W+1])) : NONE;
    end
    acc  = is_max ? sum_t'(max4(best)) : sum8_wide(total);
    code = e4m3_order_code(acc[ELEM_W-1:0]);
    cls3_r   <= cls2_r;
    exp3_r   <= (is_max && i_fp8) ? e4m3_exp(code, bexp_t'(exp2_r)) : exp2_r;
    total3_r <= acc;
  end

  // ==========================================================================
  // S4: candidate
  // ==========================================================================
  // A maximum becomes the key of its normalized value. A sum carries its
  // exponent, doubled for squares, and the lead count that the adder takes.
  logic     v4_r;
  cand_t    cand4_r;
  sum_pay_t sum_pay;
  key_t     mx_key;
  key_t     fi_key;
  elem_t    max_elem;

  // A maximum other than NONE is one element, so only its low byte is
  // normalized. That keeps the wide leading sign count off the key path.
  always_comb begin
    max_elem     = total3_r[ELEM_W-1:0];
    sum_pay.sum  = total3_r;
    sum_pay.exp  = is_sq ? (SUM_EXP_W'(exp3_r) <<< 1) : SUM_EXP_W'(exp3_r);
    sum_pay.lead = ADD_LEAD_W'(lead_signs(LEAD_MAX_W'(total3_r), ADD_OP_W));

    if (total3_r == sum_t'(NONE)) begin
      mx_key = KEY_MASK;
    end else if (i_fp8) begin
      mx_key = key_of(e4m3_fi32_at(e4m3_order_code(max_elem), exp3_r));
    end else if (total3_r == '0) begin
      mx_key = KEY_ZERO;
    end else begin
      mx_key = key_of(fi32_normalize(FRAC_W'(max_elem), bexp_t'(exp3_r)));
    end

    fi_key = key3_r[0];
    for (int g = 1; g < int'(K3); g++) begin
      fi_key = key_max(fi_key, key3_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v4_r <= 1'b0;
    end else begin
      v4_r <= v3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cand4_r.cls <= cls3_r;
    if (i_fi32) begin
      cand4_r.pay <= PAY_W'(fi_key);
    end else if (is_max) begin
      cand4_r.pay <= PAY_W'(mx_key);
    end else begin
      cand4_r.pay <= PAY_W'(sum_pay);
    end
  end

  assign o_valid = v4_r;
  assign o_cand  = cand4_r;
  assign o_busy  = v0_r || v1_r || v2_r || v3_r || v4_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic grid_in_range;

  always_comb begin
    grid_in_range = (grid_adjust >= -E4M3_ADJUST_OFFSET) && (grid_adjust <= exp_adj_t'(2));
    for (int i = 0; i < int'(BLOCK); i++) begin
      if (grid_elem[i] > elem_t'(E4M3_GRID_MAX) || grid_elem[i] < -elem_t'(E4M3_GRID_MAX)) begin
        grid_in_range = 1'b0;
      end
    end
  end

  a_max_elem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v3_r && is_max && !i_fi32 |-> total3_r == sum_t'(NONE) || total3_r == sum_t'(max_elem));

  a_max_unmasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v3_r && is_max && !i_fi32 && i_masked |-> total3_r != sum_t'(-(2 ** (ELEM_W - 1))));

  // An MXINT8 row's exponent fits eight bits. An FI32 tile has no exponent
  // word, so the field is stale there.
  a_int_exp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v3_r && !i_fp8 && !i_fi32 |-> exp3_r == op_exp_t'(bexp_t'(exp3_r)));

  a_grid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v0_r && fp8_grid |-> grid_in_range);

  a_fp8_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v0_r |-> !(i_fp8 && i_fi32));

endmodule
