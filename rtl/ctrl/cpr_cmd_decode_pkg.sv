// ============================================================================
// cpr_cmd_decode_pkg.sv  Spans and field checks of the command decoder
// ============================================================================
package cpr_cmd_decode_pkg;

  // Each decoder part uses only part of the checks
  /* verilator lint_off UNUSEDPARAM */

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_lut_pkg::*;

  // ==========================================================================
  // Spans
  // ==========================================================================
  // Every gbuf operand is described as a span: tiles at base + a x pitch_a +
  // b x pitch_b for a below count_a and b below count_b, the last tile being
  // size words long. Its bounding range ends at base + (count_a - 1) x
  // pitch_a + (count_b - 1) x pitch_b + size - 1, computed without wrap.
  localparam int unsigned NUM_SPANS = 13;
  localparam int unsigned SPAN_W = 16;
  localparam int unsigned SPAN_CARRY_W = SPAN_W + 1;

  localparam int unsigned SPAN_IN0 = 0;
  localparam int unsigned SPAN_OUT0 = 1;
  localparam int unsigned SPAN_IN1 = 2;
  localparam int unsigned SPAN_OUT1 = 5;
  localparam int unsigned SPAN_PSUM = 7;
  localparam int unsigned SPAN_BIAS = 8;
  localparam int unsigned SPAN_SCALE = 9;
  localparam int unsigned SPAN_AUX = 10;

  localparam logic [SPAN_W-1:0] GBUF_LIMIT = SPAN_W'(GBUF_WORDS);
  localparam int unsigned ROWS_LIMIT = MAX_ROWS;
  localparam int unsigned KBLK_LIMIT = MAX_KBLOCKS;

  // TMATMUL segments and the vector argument field
  localparam int unsigned MM_SEGS = 3;
  localparam int unsigned MM_NSEG_W = 2;
  localparam int unsigned VEC_ARG_W = 32;

  typedef enum logic [1:0] {
    TILE_MX8  = 2'd0,
    TILE_MX4  = 2'd1,
    TILE_FI32 = 2'd2
  } tile_e;

  typedef struct packed {
    logic              rd;
    logic              wr;
    logic [SPAN_W-1:0] base;
    logic [SPAN_W-1:0] count_a_m1;
    logic [SPAN_W-1:0] pitch_a;
    logic [SPAN_W-1:0] count_b_m1;
    logic [SPAN_W-1:0] pitch_b;
    logic [SPAN_W-1:0] size;
  } span_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [SPAN_W-1:0] tile_words(tile_e kind, logic [SPAN_W-1:0] rows);
    case (kind)
      TILE_MX4:  return SPAN_W'(1) + ((rows + SPAN_W'(1)) >> 1);
      TILE_FI32: return rows << 2;
      default:   return SPAN_W'(1) + rows;
    endcase
  endfunction

  // Rows of the last group of BLOCK rows, 1 to BLOCK
  function automatic logic [SPAN_W-1:0] last_rows(logic [SPAN_W-1:0] rows);
    logic [BLOCK_W-1:0] rows_m1;
    rows_m1 = BLOCK_W'(rows - SPAN_W'(1));
    return SPAN_W'(rows_m1) + SPAN_W'(1);
  endfunction

  function automatic logic [SPAN_W-1:0] groups_m1(logic [SPAN_W-1:0] rows);
    return (rows - SPAN_W'(1)) >> BLOCK_W;
  endfunction

  function automatic logic [SPAN_W-1:0] min_block(logic [SPAN_W-1:0] rows);
    return (rows > SPAN_W'(BLOCK)) ? SPAN_W'(BLOCK) : rows;
  endfunction

  // Tiled tensor of rows x blocks with pitch_g between row groups
  function automatic span_t tensor_span(logic rd, logic wr, logic [SPAN_W-1:0] base,
                                        logic [SPAN_W-1:0] rows, logic [SPAN_W-1:0] blocks,
                                        logic [SPAN_W-1:0] pitch_g, logic [SPAN_W-1:0] pitch_k,
                                        tile_e kind);
    span_t s;
    s.rd         = rd;
    s.wr         = wr;
    s.base       = base;
    s.count_a_m1 = groups_m1(rows);
    s.pitch_a    = pitch_g;
    s.count_b_m1 = blocks - SPAN_W'(1);
    s.pitch_b    = pitch_k;
    s.size       = tile_words(kind, last_rows(rows));
    return s;
  endfunction

  // A used pitch must hold the largest tile along its axis
  function automatic logic pitch_bad(logic [SPAN_W-1:0] rows, logic [SPAN_W-1:0] blocks,
                                     logic [SPAN_W-1:0] pitch_g, logic [SPAN_W-1:0] pitch_k,
                                     tile_e kind);
    logic bad_g;
    logic bad_k;
    bad_g = (rows > SPAN_W'(BLOCK)) && (pitch_g < tile_words(kind, SPAN_W'(BLOCK)));
    bad_k = (blocks > SPAN_W'(1)) && (pitch_k < tile_words(kind, min_block(rows)));
    return bad_g || bad_k;
  endfunction

  function automatic logic rows_bad(logic [SPAN_W-1:0] rows);
    return (rows == SPAN_W'(0)) || (rows > SPAN_W'(ROWS_LIMIT));
  endfunction

  function automatic logic blocks_bad(logic [SPAN_W-1:0] blocks);
    return (blocks == SPAN_W'(0)) || (blocks > SPAN_W'(KBLK_LIMIT));
  endfunction

  function automatic logic addr_bad(logic [SPAN_W-1:0] addr);
    return addr >= GBUF_LIMIT;
  endfunction

  // Bias or rescale vector base, or an immediate that is not checked
  function automatic logic vec_bad(vec_mode_e mode, logic [VEC_ARG_W-1:0] arg);
    return ((mode == VEC_N) || (mode == VEC_M)) && ((arg[31:16] != '0) || addr_bad(arg[15:0]));
  endfunction

  // Bias or rescale vector of count values
  function automatic span_t vec_span(vec_mode_e mode, logic [SPAN_W-1:0] base,
                                     logic [SPAN_W-1:0] n_count, logic [SPAN_W-1:0] m_count);
    span_t              s;
    logic  [SPAN_W-1:0] count;
    count  = (mode == VEC_N) ? n_count : m_count;
    s      = '0;
    s.rd   = (mode == VEC_N) || (mode == VEC_M);
    s.base = base;
    s.size = (count + SPAN_W'(FI32_PER_WORD - 1)) >> $clog2(FI32_PER_WORD);
    return s;
  endfunction

  function automatic logic core_bad(logic core);
    return int'(core) >= NUM_CORES;
  endfunction

  // comb_fp8 without a combine
  function automatic logic comb_fp8_bad(logic comb_fp8, combine_e combine);
    return comb_fp8 && (combine == COMB_NONE);
  endfunction

  // Output tile, MXFP8 as MXINT8
  function automatic tile_e out_tile(out_fmt_e fmt);
    return (fmt == OUT_FI32) ? TILE_FI32 : TILE_MX8;
  endfunction

  // Words of a function's table image in this build
  function automatic logic [SPAN_W-1:0] load_words(func_e func);
    case (func)
      FUNC_EXP:   return SPAN_W'(table_words(0));
      FUNC_RECIP: return SPAN_W'(table_words(1));
      FUNC_RSQRT: return SPAN_W'(table_words(2));
      default:    return SPAN_W'(table_words(3));
    endcase
  endfunction

  function automatic tile_e op_tile(op_fmt_e fmt);
    return (fmt == FMT_MXINT4) ? TILE_MX4 : TILE_MX8;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
