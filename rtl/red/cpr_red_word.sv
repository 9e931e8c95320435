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
  // Elements are reduced in pairs (S1), groups of four pairs (S2) and the
  // rest (S3). FI32 lanes are keyed in S1 and compared in pairs after.
  localparam int unsigned N1     = BLOCK / 2;
  localparam int unsigned N2     = (N1 + 3) / 4;
  localparam int unsigned P1_W   = 2 * ELEM_W + 1;
  localparam int unsigned P2_W   = P1_W + 2;
  localparam int unsigned K2     = (FI32_PER_WORD + 1) / 2;
  localparam int unsigned K3     = (K2 + 1) / 2;
  localparam int unsigned S1_W   = (N1 * P1_W > FI32_PER_WORD * KEY_W) ?
                                   N1 * P1_W : FI32_PER_WORD * KEY_W;
  localparam int unsigned S2_W   = (N2 * P2_W > K2 * KEY_W) ? N2 * P2_W : K2 * KEY_W;

  typedef logic signed [P1_W-1:0] p1_t;
  typedef logic signed [P2_W-1:0] p2_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // An element left out of a maximum
  localparam p1_t NONE = p1_t'(-2 * (2 ** (ELEM_W - 1)));

  // Balanced trees of four
  function automatic p2_t sum4(p2_t value[4]);
    return (value[0] + value[1]) + (value[2] + value[3]);
  endfunction

  function automatic sum_t sum4_wide(p2_t value[4]);
    return (sum_t'(value[0]) + sum_t'(value[1])) + (sum_t'(value[2]) + sum_t'(value[3]));
  endfunction

  function automatic p2_t max4(p2_t value[4]);
    p2_t low;
    p2_t high;
    low  = (value[0] > value[1]) ? value[0] : value[1];
    high = (value[2] > value[3]) ? value[2] : value[3];
    return (low > high) ? low : high;
  endfunction

  logic is_max;
  logic is_sq;

  assign is_max = (i_kind == RED_MAX);
  assign is_sq  = (i_kind == RED_SUMSQ);

  // ==========================================================================
  // S0: input word, exponents and FI32 shifts
  // ==========================================================================
  // The normalizing shift of each FI32 lane is found here, so that S1 only
  // shifts and keys.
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
  // S1: element values and pairs, or FI32 keys
  // ==========================================================================
  // The exponent word of the next tile can arrive in this cycle at the
  // earliest, so the row's exponent byte is still in the register.
  logic [S1_W-1:0] part1;
  logic            v1_r;
  cls_t            cls1_r;
  bexp_t           exp1_r;
  logic [S1_W-1:0] part1_r;

  key_t lane_key [FI32_PER_WORD];
  p1_t  pair     [N1];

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
    for (int j = 0; j < int'(N1); j++) begin
      p1_t value [2];
      for (int h = 0; h < 2; h++) begin
        elem_t m;
        logic  left_out;
        m        = data0_r[(2*j+h)*ELEM_W+:ELEM_W];
        left_out = i_masked && (m == elem_t'(-128));
        if (is_max) begin
          value[h] = left_out ? NONE : p1_t'(m);
        end else if (left_out) begin
          value[h] = '0;
        end else if (is_sq) begin
          value[h] = p1_t'(m) * p1_t'(m);
        end else begin
          value[h] = p1_t'(m);
        end
      end
      if (is_max) begin
        pair[j] = (value[0] > value[1]) ? value[0] : value[1];
      end else begin
        pair[j] = value[0] + value[1];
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
      for (int j = 0; j < int'(N1); j++) begin
        part1[j*P1_W+:P1_W] = pair[j];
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
    exp1_r  <= exps_r[cls0_r.row*EXP_W+:EXP_W];
    part1_r <= part1;
  end

  // ==========================================================================
  // S2: groups of four
  // ==========================================================================
  logic [S2_W-1:0] part2;
  logic            v2_r;
  cls_t            cls2_r;
  bexp_t           exp2_r;
  logic [S2_W-1:0] part2_r;

  key_t group_key [K2];
  p2_t  group_val [N2];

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
    for (int g = 0; g < int'(N2); g++) begin
      p2_t value [4];
      for (int q = 0; q < 4; q++) begin
        value[q] = is_max ? p2_t'(NONE) : '0;
        if (4 * g + q < int'(N1)) begin
          value[q] = p2_t'($signed(part1_r[(4*g+q)*P1_W+:P1_W]));
        end
      end
      group_val[g] = is_max ? max4(value) : sum4(value);
    end
  end

  always_comb begin
    part2 = '0;
    if (i_fi32) begin
      for (int g = 0; g < int'(K2); g++) begin
        part2[g*KEY_W+:KEY_W] = group_key[g];
      end
    end else begin
      for (int g = 0; g < int'(N2); g++) begin
        part2[g*P2_W+:P2_W] = group_val[g];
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
  logic  v3_r;
  cls_t  cls3_r;
  bexp_t exp3_r;
  sum_t  total3_r;
  key_t  key3_r [K3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_r <= 1'b0;
    end else begin
      v3_r <= v2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_t acc;
    p2_t  total [4];
    for (int g = 0; g < int'(K3); g++) begin
      key3_r[g] <= (2 * g + 1 < int'(K2)) ?
          key_max(part2_r[2*g*KEY_W+:KEY_W], part2_r[(2*g+1)*KEY_W+:KEY_W]) :
          part2_r[2*g*KEY_W+:KEY_W];
    end
    for (int g = 0; g < 4; g++) begin
      if (g < int'(N2)) begin
        total[g] = p2_t'($signed(part2_r[g*P2_W+:P2_W]));
      end else begin
        total[g] = is_max ? p2_t'(NONE) : '0;
      end
    end
    acc = is_max ? sum_t'(max4(total)) : sum4_wide(total);
    cls3_r   <= cls2_r;
    exp3_r   <= exp2_r;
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
    end else if (total3_r == '0) begin
      mx_key = KEY_ZERO;
    end else begin
      mx_key = key_of(fi32_normalize(FRAC_W'(max_elem), exp3_r));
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
  a_max_elem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v3_r && is_max && !i_fi32 |-> total3_r == sum_t'(NONE) || total3_r == sum_t'(max_elem));

endmodule
