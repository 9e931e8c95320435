// ============================================================================
// cpr_ppa_pkg.sv  Post-processing array internal types
// ============================================================================
package cpr_ppa_pkg;

  /* verilator lint_off UNUSEDPARAM */

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;

  // ==========================================================================
  // Arithmetic
  // ==========================================================================
  // Internal exponents: FI32 exponents, less normalizing shifts, plus the
  // product exponents, with room for the zero placement below all of them
  localparam int unsigned XEXP_W = 12;
  typedef logic signed [XEXP_W-1:0] xexp_t;
  localparam xexp_t XEXP_ZERO = -12'sd1024;

  // Leading zeros of a 64-bit vector, 64 when it is zero. The count is
  // formed as a tree, because a priority chain over 48 bits does not fit
  // one stage.
  localparam int unsigned LEAD_MAX_W   = 48;
  localparam int unsigned LEAD_MARKS   = 64;
  localparam int unsigned LEAD_COUNT_W = $clog2(LEAD_MARKS + 1);
  typedef logic [$clog2(LEAD_MAX_W)-1:0] lead_t;
  typedef logic [LEAD_COUNT_W-1:0] lead_count_t;

  function automatic lead_count_t lead_zeros(logic [LEAD_MARKS-1:0] marks);
    logic        [LEAD_MARKS-1:0] zero;
    lead_count_t                  count[LEAD_MARKS];
    for (int i = 0; i < LEAD_MARKS; i++) begin
      zero[i]  = !marks[i];
      count[i] = '0;
    end
    for (int step = 1; step < LEAD_MARKS; step = step * 2) begin
      for (int i = 0; i < LEAD_MARKS; i = i + 2 * step) begin
        count[i] = zero[i+step] ? (lead_count_t'(step) | count[i]) : count[i+step];
        zero[i]  = zero[i+step] && zero[i];
      end
    end
    return zero[0] ? lead_count_t'(LEAD_MARKS) : count[0];
  endfunction

  // Redundant sign bits of the low width bits of value, width - 1 for 0 and
  // -1. The adders take these counts from the stage before their own.
  function automatic lead_t lead_signs(logic [LEAD_MAX_W-1:0] value, int unsigned width);
    logic        [LEAD_MARKS-1:0] marks;
    lead_count_t                  count;
    marks = '0;
    for (int k = 0; k < LEAD_MAX_W - 1; k++) begin
      if (k + 2 <= int'(width)) marks[LEAD_MARKS-1-k] = value[width-2-k] ^ value[width-1-k];
    end
    count = lead_zeros(marks);
    return (count >= lead_count_t'(width - 1)) ? lead_t'(width - 1) : lead_t'(count);
  endfunction

  // Trailing zeros of the low width bits of value, width when they are zero
  function automatic lead_t trail_count(logic [LEAD_MAX_W-1:0] value, int unsigned width);
    logic        [LEAD_MARKS-1:0] marks;
    lead_count_t                  count;
    marks = '0;
    for (int k = 0; k < LEAD_MAX_W; k++) begin
      if (k < int'(width)) marks[LEAD_MARKS-1-k] = value[k];
    end
    count = lead_zeros(marks);
    return (count >= lead_count_t'(width)) ? lead_t'(width) : lead_t'(count);
  endfunction

  // Stage latencies of the lane units
  localparam int unsigned ROUND_LAT = 3;
  localparam int unsigned ADD_LAT   = 3 + ROUND_LAT;
  localparam int unsigned MUL_LAT   = 2 + ROUND_LAT;
  localparam int unsigned COMB_AT   = ADD_LAT + MUL_LAT;
  localparam int unsigned COMB_LAT  = 4 + ADD_LAT;
  localparam int unsigned LANE_LAT  = COMB_AT + COMB_LAT;
  // A function result ahead of combine waits in its lane, so that the lane
  // multiplier takes it from a register
  localparam int unsigned FUNC_HOLD = 1;

  // Rotary and combine share one multiplier and adder a lane. Bit 2 marks
  // an MXFP8 combine tensor, whose elements the lanes decode.
  typedef enum logic [2:0] {
    COMB_MODE_NONE    = 3'd0,
    COMB_MODE_MUL     = 3'd1,
    COMB_MODE_ADD     = 3'd2,
    COMB_MODE_ROT     = 3'd3,
    COMB_MODE_MUL_FP8 = 3'd5,
    COMB_MODE_ADD_FP8 = 3'd6
  } comb_mode_e;

  // Place of the function stage: none, ahead of combine, or after rotary
  typedef enum logic [1:0] {
    ROUTE_NONE = 2'd0,
    ROUTE_PRE  = 2'd1,
    ROUTE_POST = 2'd2
  } func_route_e;

  // Rescale operand of a command without rescale
  localparam fi32_t FI32_ONE = '{exp: 8'sd0, frac: 24'sd1};

  // ==========================================================================
  // Operand fetch
  // ==========================================================================
  // A tile's vector slice can start inside a word, so it may take one word
  // more than BLOCK values
  localparam int unsigned VEC_WORDS   = FI32_ROW_WORDS + 1;
  localparam int unsigned VOFS_W      = (FI32_PER_WORD > 1) ? $clog2(FI32_PER_WORD) : 1;
  localparam int unsigned HDR_READS   = 2 * VEC_WORDS;
  // A record holds the tile's BLOCK values of each vector, first value first
  localparam int unsigned REC_WORDS   = 2 * FI32_ROW_WORDS;
  localparam int unsigned HDR_IDX_W   = $clog2(HDR_READS);
  // Words of POST input that one drain beat takes
  localparam int unsigned IN_BEAT_WORDS = DRAIN_LANES / FI32_PER_WORD;
  localparam int unsigned IN_FIFO_DEPTH = 2 * FI32_ROW_WORDS;
  localparam int unsigned AUX_FIFO_DEPTH = 6;
  localparam int unsigned AUX_TABLES = 2;
  localparam int unsigned AUX_POP_W = $clog2(AUX_TABLES + 1);
  // Row reads: POST input exponent, input words, two auxiliary exponents
  // and two auxiliary row words
  localparam int unsigned ROW_STEPS   = 1 + FI32_ROW_WORDS + 4;
  localparam int unsigned RD_FLIGHT   = 8;
  localparam int unsigned CFG_DEPTH   = 4;
  localparam int unsigned IDX_W       = 16;

  typedef logic [IDX_W-1:0] vidx_t;
  typedef logic [VOFS_W-1:0] vofs_t;

  // Place of a tile's slice of an FI32 vector
  typedef struct packed {
    logic     by_lane;
    vofs_t    offset;
    gaddr_t   word0;
    row_cnt_t words;
  } vec_place_t;

  localparam int unsigned TAG_IDX_W = (HDR_IDX_W > BLOCK_W) ? HDR_IDX_W : BLOCK_W;
  localparam int unsigned CMD_ID_W  = 2;

  typedef logic [CMD_ID_W-1:0] cmd_id_t;

  // Read destinations
  typedef enum logic [1:0] {
    DEST_HDR = 2'd0,
    DEST_IN  = 2'd1,
    DEST_AUX = 2'd2
  } rd_dest_e;

  // sel is the record slot of a header word, or the exponent latch of an
  // auxiliary word (cos or combine 0, sin 1). index is the header word, or
  // the exponent byte of a row word.
  typedef struct packed {
    rd_dest_e             dest;
    logic                 sel;
    logic                 is_exp;
    logic [TAG_IDX_W-1:0] index;
  } rd_tag_t;

  // Stream entry: a row word with its exponent byte
  typedef struct packed {
    bexp_t exp;
    word_t word;
  } stream_t;

  // ==========================================================================
  // Command held by the PPA until its last tile
  // ==========================================================================
  typedef struct packed {
    tag_t     tag;
    cmd_raw_t cmd;
  } ppa_cmd_t;

  // ==========================================================================
  // Tile record: what the input stage needs for one tile
  // ==========================================================================
  typedef struct packed {
    vec_mode_e mode;
    logic      by_lane;
    vofs_t     offset;
    logic [FI32_W-1:0] imm;
  } vec_sel_t;

  typedef struct packed {
    cmd_id_t    id;
    logic       post;
    logic       last;
    tile_desc_t desc;
    logic       in_fi32;
    logic       in_fp8;
    logic       in_masked;
    logic       negate;
    vec_sel_t   bias;
    vec_sel_t   scale;
    combine_e   combine;
    logic       comb_fp8;
    logic       rotary;
    func_e      func;
  } tile_rec_t;

  // Row fetch job of one tile
  typedef struct packed {
    logic     post;
    logic     in_fi32;
    gaddr_t   in_addr;
    logic     cmb;
    gaddr_t   cmb_addr;
    logic     rotary;
    gaddr_t   cos_addr;
    gaddr_t   sin_addr;
    row_idx_t rot_row;
    gaddr_t   rot_pitch;
    row_cnt_t rows;
  } row_job_t;

  // ==========================================================================
  // Beat in the lanes
  // ==========================================================================
  typedef struct packed {
    logic                    valid;
    row_idx_t                row;
    logic [DRAIN_BEAT_W-1:0] beat;
    logic                    last;
    tile_desc_t              desc;
  } beat_ctl_t;

  // Combine or rotary operand elem x 2^exp. An MXFP8 element needs the
  // wider exponent: up to 14 x 2^132 at X = 127.
  typedef struct packed {
    logic signed [ELEM_W-1:0] elem;
    op_exp_t                  exp;
  } mx_value_t;

  // ==========================================================================
  // MXFP8 elements
  // ==========================================================================
  // An E4M3 element times 2^x enters as a signed significand of at most 15
  // and an exponent, rounded as its FI32 conversion is. Below exponent -128
  // the significand is shifted right with ties to even, and the stage that
  // takes the element rounds its own result once more, as the model does.
  // 0x7F, and 0xFF where it is not the mask code, read as 448.
  //
  // The exponent is x - 9 + b, for b the exponent field less one, or 0 for
  // a subnormal. Only x from -128 to -120 can take it below -128, and only
  // x from 123 to 127 above 127, so both tests add b to the low four bits
  // of x. Every shifted significand is formed from the code alone, and the
  // sum only selects one, because x reaches every lane late.
  localparam int unsigned E4M3_SHIFT_W = 4;
  localparam int unsigned E4M3_SUM_W   = E4M3_SHIFT_W + 1;
  localparam int unsigned E4M3_WIN_W   = 2 * E4M3_MANT_W;
  // A shift of this or more leaves zero
  localparam int unsigned E4M3_DOWNS   = E4M3_MANT_W + 1;
  localparam int unsigned E4M3_UPS     = 6;
  localparam op_exp_t     E4M3_EXP_MIN = op_exp_t'(FI32_EXP_MIN);
  localparam op_exp_t     E4M3_STEP    = -9'sd9;
  localparam bexp_t       E4M3_LOW_X   = -8'sd119;
  localparam bexp_t       E4M3_HIGH_X  = 8'sd123;
  // With x below -119, x + 128 + b below 9 falls under -128 by the
  // difference. With x from 123 on, x - 112 + b above 24 passes 127 by the
  // difference.
  localparam int unsigned E4M3_FLOOR   = 9;
  localparam int unsigned E4M3_CEIL    = 24;

  typedef logic [E4M3_SHIFT_W-1:0] e4m3_shift_t;
  typedef logic [E4M3_SUM_W-1:0]   e4m3_sum_t;
  typedef logic [E4M3_MANT_W-1:0]  e4m3_mag_t;

  typedef struct packed {
    logic        negative;
    e4m3_mag_t   mag;
    e4m3_shift_t binade;
  } e4m3_field_t;

  function automatic e4m3_field_t e4m3_field(logic [ELEM_W-1:0] code);
    e4m3_field_t f;
    logic [3:0]  field_e;
    logic [2:0]  field_f;
    field_e = code[6:3];
    field_f = code[2:0];
    if (field_e == 4'd15 && field_f == 3'd7) begin
      field_f = 3'd6;
    end
    f.negative = code[7];
    f.mag      = {field_e != '0, field_f};
    f.binade   = (field_e == '0) ? '0 : field_e - 4'd1;
    return f;
  endfunction

  // x + 128 + b, or x - 112 + b, from the low four bits of x
  function automatic e4m3_sum_t e4m3_depth(e4m3_shift_t x_low, e4m3_shift_t binade);
    return E4M3_SUM_W'(x_low) + E4M3_SUM_W'(binade);
  endfunction

  // Significand shifted right by a constant and rounded
  function automatic e4m3_mag_t e4m3_down(e4m3_mag_t mag, int unsigned shift);
    logic [E4M3_WIN_W-1:0] window;
    logic                  round_up;
    window   = {mag, {E4M3_MANT_W{1'b0}}} >> shift;
    round_up = window[E4M3_MANT_W-1] &&
               ((window[E4M3_MANT_W-2:0] != '0) || window[E4M3_MANT_W]);
    return window[E4M3_WIN_W-1:E4M3_MANT_W] + E4M3_MANT_W'(round_up);
  endfunction

  function automatic elem_t e4m3_signed(logic negative, e4m3_mag_t mag);
    return negative ? -$signed(ELEM_W'(mag)) : $signed(ELEM_W'(mag));
  endfunction

  // Combine operand
  function automatic mx_value_t e4m3_operand(logic [ELEM_W-1:0] code, bexp_t x);
    e4m3_field_t f;
    e4m3_sum_t   depth;
    elem_t       down[E4M3_DOWNS];
    mx_value_t   v;
    f     = e4m3_field(code);
    depth = e4m3_depth(x[E4M3_SHIFT_W-1:0], f.binade);
    for (int shift = 0; shift < int'(E4M3_DOWNS); shift++) begin
      down[shift] = e4m3_signed(f.negative, e4m3_down(f.mag, shift));
    end
    v.elem = down[0];
    v.exp  = op_exp_t'(x) + E4M3_STEP + op_exp_t'({1'b0, f.binade});
    if (x < E4M3_LOW_X && depth < E4M3_SUM_W'(E4M3_FLOOR)) begin
      v.exp = E4M3_EXP_MIN;
      for (int shift = 1; shift < int'(E4M3_DOWNS); shift++) begin
        if (depth == E4M3_SUM_W'(E4M3_FLOOR - shift)) begin
          v.elem = down[shift];
        end
      end
      if (depth <= E4M3_SUM_W'(E4M3_FLOOR - E4M3_DOWNS)) begin
        v.elem = '0;
      end
    end
    return v;
  endfunction

  // POST input value, not normalized. Above exponent 127 the significand
  // moves up instead, by at most 5.
  function automatic fi32_t e4m3_value(logic [ELEM_W-1:0] code, bexp_t x);
    e4m3_field_t              f;
    e4m3_sum_t                height;
    logic signed [FRAC_W-1:0] low_frac;
    mx_value_t                v;
    fi32_t                    r;
    f        = e4m3_field(code);
    height   = e4m3_depth(x[E4M3_SHIFT_W-1:0], f.binade);
    low_frac = FRAC_W'(e4m3_signed(f.negative, f.mag));
    v        = e4m3_operand(code, x);
    r.exp    = EXP_W'(v.exp);
    r.frac   = FRAC_W'(v.elem);
    if (x >= E4M3_HIGH_X && height > E4M3_SUM_W'(E4M3_CEIL)) begin
      r.exp = FI32_EXP_MAX;
      for (int shift = 1; shift < int'(E4M3_UPS); shift++) begin
        if (height == E4M3_SUM_W'(E4M3_CEIL + shift)) begin
          r.frac = low_frac <<< shift;
        end
      end
    end
    return r;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
