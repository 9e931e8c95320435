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

  // Rotary and combine share one multiplier and adder a lane
  typedef enum logic [1:0] {
    COMB_MODE_NONE = 2'd0,
    COMB_MODE_MUL  = 2'd1,
    COMB_MODE_ADD  = 2'd2,
    COMB_MODE_ROT  = 2'd3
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
    logic       in_masked;
    logic       negate;
    vec_sel_t   bias;
    vec_sel_t   scale;
    combine_e   combine;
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

  typedef struct packed {
    logic signed [ELEM_W-1:0] elem;
    bexp_t                    exp;
  } mx_value_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
