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

  // Values a cycle on the drain from ACC to PPA
  localparam int unsigned DRAIN_LANES = (BLOCK >= 16) ? 16 : BLOCK;
  localparam int unsigned DRAIN_BEATS = BLOCK / DRAIN_LANES;
  localparam int unsigned DRAIN_BEAT_W = (DRAIN_BEATS > 1) ? $clog2(DRAIN_BEATS) : 1;

  typedef logic [BLOCK_W-1:0] row_idx_t;
  typedef logic [BLOCK_W:0]   row_cnt_t;

  // ==========================================================================
  // Tile descriptor: what the PPA does with one finished accumulator tile
  // ==========================================================================
  typedef struct packed {
    tag_t     tag;
    logic     last_tile;
    out_fmt_e fmt;
    logic     masked;
    gaddr_t   out_addr;
    row_cnt_t rows;
    row_cnt_t lanes;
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
