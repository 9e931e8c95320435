// ============================================================================
// cpr_mpa_pkg.sv  Matrix processing array internal types
// ============================================================================
package cpr_mpa_pkg;

  /* verilator lint_off UNUSEDPARAM */

  import cpr_pkg::*;
  import cpr_core_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned FETCH_SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(FETCH_SLOTS);
  // The return buffer hands on as many words a cycle as the read ports
  // bring in
  localparam int unsigned OPA_PORTS = GB_RD_OPA_PORTS;
  localparam int unsigned FETCH_WORDS = OPA_PORTS;
  localparam int unsigned ROW_FIFO_DEPTH = 16;
  localparam int unsigned EXP_FIFO_DEPTH = 2;
  localparam int unsigned WALK_FIFO_DEPTH = 2;
  localparam int unsigned STEP_FIFO_DEPTH = 4;
  localparam int unsigned TILE_FIFO_DEPTH = 4;
  localparam int unsigned FANOUT_LANES = (BLOCK >= 8) ? 8 : BLOCK;
  localparam int unsigned FANOUT_COPIES = BLOCK / FANOUT_LANES;
  localparam int unsigned GROUP_W = ROWS_W;

  // Word index inside a tile, 0 is the exponent word
  typedef logic [BLOCK_W:0] tile_word_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [KBLK_W-1:0] kblk_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ==========================================================================
  // One K step: a stationary tile against a streamed tile
  // ==========================================================================
  typedef struct packed {
    gaddr_t     stat_addr;
    logic       stat_fp;
    op_fmt_e    stat_fmt;
    row_cnt_t   stat_rows;
    gaddr_t     strm_addr;
    logic       strm_fp;
    op_fmt_e    strm_fmt;
    row_cnt_t   strm_rows;
    logic       first;
    logic       last;
    logic       cmd_end;
    tile_desc_t desc;
  } mpa_step_t;

  // ==========================================================================
  // One output tile, announced ahead of its K steps for the preload
  // ==========================================================================
  typedef struct packed {
    tag_t     tag;
    logic     preload;
    gaddr_t   addr;
    row_cnt_t rows;
  } mpa_tile_t;

  // ==========================================================================
  // Fetched word tag
  // ==========================================================================
  // Row words of the floating-point formats are converted on their way out
  // of the return buffer
  typedef struct packed {
    logic       streamed;
    logic       fp;
    op_fmt_e    fmt;
    logic       tile_end;
    tile_word_t index;
  } fetch_tag_t;

  // ==========================================================================
  // Streamed row in the operand register
  // ==========================================================================
  typedef struct packed {
    logic              valid;
    row_cnt_t          lanes;
    logic              buf_sel;
    row_idx_t          row;
    logic              first;
    logic              last;
    logic              close;
    logic              desc_valid;
    tile_desc_t        desc;
    op_exp_t           exp;
    elem_t [BLOCK-1:0] elem;
  } mpa_operand_t;

  // Words of an MX tile of the given format and valid rows
  function automatic tile_word_t mx_tile_words(op_fmt_e fmt, row_cnt_t rows);
    tile_word_t body;
    if (fmt == FMT_MXINT4) begin
      body = tile_word_t'((rows + row_cnt_t'(1)) >> 1);
    end else begin
      body = tile_word_t'(rows);
    end
    return body + tile_word_t'(1);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
