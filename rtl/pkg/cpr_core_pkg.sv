// ============================================================================
// cpr_core_pkg.sv  Matrix core internal types
// ============================================================================
package cpr_core_pkg;

  // Each unit uses only part of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  import cpr_pkg::*;

  // ==========================================================================
  // Core constants
  // ==========================================================================
  // Cycles from a row update entering the ACC until a second update of the
  // same row may enter and read the first one's result. The MPA sequencer
  // inserts bubbles when a K step has fewer streamed rows than this.
  localparam int unsigned ACC_RMW_LATENCY = 7;

  // Accumulator buffers, one filling while the other drains
  localparam int unsigned ACC_BUFS = 2;

  // Values a cycle on the drain from ACC to PPA
  localparam int unsigned DRAIN_LANES = (BLOCK >= 16) ? 16 : BLOCK;
  localparam int unsigned DRAIN_BEATS = BLOCK / DRAIN_LANES;
  localparam int unsigned DRAIN_BEAT_W = (DRAIN_BEATS > 1) ? $clog2(DRAIN_BEATS) : 1;

  // Tile coordinates, segments and the causal diagonal
  localparam int unsigned TILE_POS_W = $clog2(MAX_ROWS / BLOCK);
  localparam int unsigned N_POS_W    = $clog2(3 * MAX_ROWS);
  localparam int unsigned SEG_W      = 2;
  localparam int unsigned MM_SEGS    = 3;
  localparam int unsigned DIAG_W     = BLOCK_W + 2;

  typedef logic [BLOCK_W-1:0]           row_idx_t;
  typedef logic [BLOCK_W:0]             row_cnt_t;
  typedef logic [TILE_POS_W-1:0]        tile_pos_t;
  typedef logic [N_POS_W-1:0]           n_pos_t;
  typedef logic [SEG_W-1:0]             seg_idx_t;
  typedef logic signed [DIAG_W-1:0]     diag_t;

  // ==========================================================================
  // Tile descriptor: how the ACC starts a tile and what the PPA does with it
  // ==========================================================================
  // Rows of the tile run along the streamed operand and lanes along the
  // stationary one. With IN1 stationary, row r is M row m_tile x BLOCK + r
  // and lane l is N row n_tile x BLOCK + l of the segment. With in0_stat
  // the two are exchanged. The N coordinate across segments adds n_base.
  //
  // A causal tile starts with lane l of row r at the mask code where
  // (in0_stat ? r - l : l - r) > diag, and at zero elsewhere. A preload
  // tile starts from the partial sum that the ACC has loaded into its
  // buffer. Both apply to the first K step only.
  typedef struct packed {
    tag_t      tag;
    logic      last_tile;
    out_fmt_e  fmt;
    logic      masked;
    gaddr_t    out_addr;
    row_cnt_t  rows;
    row_cnt_t  lanes;
    seg_idx_t  seg;
    logic      in0_stat;
    logic      rotary;
    tile_pos_t m_tile;
    tile_pos_t n_tile;
    n_pos_t    n_base;
    logic      causal;
    diag_t     diag;
    logic      preload;
  } tile_desc_t;

  // ==========================================================================
  // MPA to ACC: one streamed row of block dot products
  // ==========================================================================
  typedef struct packed {
    logic                       valid;
    logic                       buf_sel;
    row_idx_t                   row;
    logic                       first;
    logic                       last;
    logic                       close;
    logic                       desc_valid;
    tile_desc_t                 desc;
    dot_exp_t [BLOCK-1:0]       exp;
    dot_t [BLOCK-1:0]           dot;
  } mac_row_t;

  // ==========================================================================
  // MPA to ACC: partial-sum preload of the next tile of a buffer
  // ==========================================================================
  // The ACC takes a job when it is ready, writes row r of the job's buffer
  // once r is below the buffer's free_rows or passes it to the lanes of the
  // tile's first K step, and reports each row whose words have arrived and
  // each row written or passed, both in job order.
  typedef struct packed {
    logic                    start;
    logic                    buf_sel;
    gaddr_t                  addr;
    row_cnt_t                rows;
    row_cnt_t [ACC_BUFS-1:0] free_rows;
  } acc_load_t;

  // ==========================================================================
  // ACC to PPA drain beat
  // ==========================================================================
  typedef struct packed {
    logic                              valid;
    row_idx_t                          row;
    logic [DRAIN_BEAT_W-1:0]           beat;
    logic                              last;
    tile_desc_t                        desc;
    fi32_t [DRAIN_LANES-1:0]           value;
  } acc_drain_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
