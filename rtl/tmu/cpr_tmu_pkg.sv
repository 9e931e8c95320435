// ============================================================================
// cpr_tmu_pkg.sv  Tensor unit operation types
// ============================================================================
package cpr_tmu_pkg;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;

  // Line counts of a move, as wide as the command's count fields
  localparam int unsigned TMU_COUNT_W = 16;
  typedef logic [TMU_COUNT_W-1:0] tmu_count_t;

  typedef logic [BLOCK_W-1:0] tmu_byte_t;

  // ==========================================================================
  // Operations
  // ==========================================================================
  // A move is a sequence of operations, one word each. The source exponent
  // word, the token row and the destination exponent word are read before
  // the rows, and the destination exponent word is written after them.
  typedef enum logic [2:0] {
    TOP_SRC_EXP = 3'd0,
    TOP_SRC_ROW = 3'd1,
    TOP_DST_EXP = 3'd2,
    TOP_ROW     = 3'd3,
    TOP_END     = 3'd4
  } tmu_op_e;

  typedef struct packed {
    tmu_op_e   op;
    tmu_kind_e kind;
    logic      src_fp8;
    logic      dst_fp8;
    logic      rd;
    logic      wr;
    gaddr_t    waddr;
    tmu_byte_t sbyte;
    tmu_byte_t dbyte;
    tmu_byte_t pos;
    logic      move_end;
    logic      cmd_last;
    tag_t      tag;
  } tmu_op_t;

  // Write word or end marker, from the requantizer to the write port
  typedef struct packed {
    logic   wr;
    logic   move_end;
    logic   cmd_last;
    tag_t   tag;
    gaddr_t addr;
    word_t  data;
  } tmu_out_t;

  // Word written or marker passed, waiting for its write to be performed
  typedef struct packed {
    logic wr;
    logic move_end;
    logic cmd_last;
    tag_t tag;
  } tmu_retire_t;

endpackage
