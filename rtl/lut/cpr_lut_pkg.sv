// ============================================================================
// cpr_lut_pkg.sv  Table engine shapes, table flops and latency
// ============================================================================
package cpr_lut_pkg;

  /* verilator lint_off UNUSEDPARAM */

  import cpr_pkg::*;
  import cpr_core_pkg::*;

  // ==========================================================================
  // Lanes, groups and latency
  // ==========================================================================
  // The engine has one group of eight lanes. A request port carries one
  // group of a PPA beat a cycle, with one valid, ready and result valid per
  // group of the beat.
  localparam int unsigned LUT_LANES  = 8;
  localparam int unsigned LUT_GROUPS = DRAIN_LANES / LUT_LANES;
  localparam int unsigned LUT_PORTS  = NUM_CORES;
  localparam int unsigned LUT_HALF_W = (LUT_GROUPS > 1) ? $clog2(LUT_GROUPS) : 1;
  localparam int unsigned LUT_PORT_W = (LUT_PORTS > 1) ? $clog2(LUT_PORTS) : 1;

  // Lane stages: input, two of the exp product, table read, products, sum,
  // output product, and the two of the FI32 rounding unit
  localparam int unsigned LUT_ROUND_LAT = 2;
  localparam int unsigned LUT_LAT       = 7 + LUT_ROUND_LAT;
  // Stage register whose value reads the tables in the following cycle
  localparam int unsigned LUT_READ_AT   = 2;

  // ==========================================================================
  // Table shapes
  // ==========================================================================
  localparam int unsigned ITEM_W        = 32;
  localparam int unsigned ITEMS_PER_WORD = WORD_W / ITEM_W;
  localparam int unsigned NUM_FUNCS     = 4;

  // Per function, in the order exp, recip, rsqrt, SiLU
  localparam int unsigned SHAPE_K [NUM_FUNCS] = '{2, 2, 3, 4};
  localparam int unsigned SHAPE_A [NUM_FUNCS] = '{1, 2, 3, 4};
  localparam int unsigned SHAPE_B [NUM_FUNCS] = '{2, 2, 1, 3};

  // First entry and first residual slot of each function in the flat tables
  localparam int unsigned ENTRY_BASE [NUM_FUNCS] = '{0, 4, 8, 16};
  localparam int unsigned SLOT_BASE  [NUM_FUNCS] = '{0, 8, 24, 40};
  localparam int unsigned NUM_ENTRIES = 32;
  localparam int unsigned NUM_SLOTS   = 168;

  // Entries (2^K) and residual groups (2^A) of each function, and the knot
  // stride of its groups in the flat slots (2^B: knot 0, always zero, and
  // knots 1 to stride - 1)
  localparam int unsigned SHAPE_ENTRIES [NUM_FUNCS] = '{4, 4, 8, 16};
  localparam int unsigned SHAPE_GROUPS  [NUM_FUNCS] = '{2, 4, 8, 16};
  localparam int unsigned SHAPE_STRIDE  [NUM_FUNCS] = '{4, 4, 2, 8};

  // The view of one function's tables has the room of the largest shape,
  // SiLU's, with knots 1 to VIEW_STRIDE - 1 of each group
  localparam int unsigned VIEW_ENTRIES = 16;
  localparam int unsigned VIEW_GROUPS  = 16;
  localparam int unsigned VIEW_STRIDE  = 8;
  localparam int unsigned VIEW_KNOTS   = VIEW_STRIDE - 1;
  localparam int unsigned ENTRY_IDX_W  = $clog2(VIEW_ENTRIES);
  localparam int unsigned GROUP_IDX_W  = $clog2(VIEW_GROUPS);
  localparam int unsigned CELL_IDX_W   = $clog2(VIEW_STRIDE);

  // The reduced input u in [0, 1) has LUT_U_W bits. Its top K bits pick the
  // entry and the rest is t; its top A bits pick the residual group, the B
  // bits below the entry's the cell, and the rest is w. t and w are aligned
  // to the widest of any shape, that of exp and recip.
  localparam int unsigned LUT_U_W = 16;
  localparam int unsigned LUT_T_W = LUT_U_W - SHAPE_K[0];
  localparam int unsigned LUT_W_W = LUT_U_W - SHAPE_K[0] - SHAPE_B[0];

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned table_items(int unsigned f);
    return (1 << SHAPE_K[f]) + (1 << (SHAPE_A[f] + SHAPE_B[f])) / 4;
  endfunction

  function automatic int unsigned table_words(int unsigned f);
    return (table_items(f) + ITEMS_PER_WORD - 1) / ITEMS_PER_WORD;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned LOAD_IDX_W = $clog2(table_words(3) + 1);

  // ==========================================================================
  // Table contents
  // ==========================================================================
  // Fields of a table entry, one item, and a residual knot
  localparam int unsigned LUT_SCALE_W = 4;
  localparam int unsigned LUT_SLOPE_W = 12;
  localparam int unsigned LUT_BASE_W  = 16;
  localparam int unsigned KNOT_W      = 8;

  typedef struct packed {
    logic [LUT_SCALE_W-1:0]        scale;
    logic signed [LUT_SLOPE_W-1:0] slope;
    logic [LUT_BASE_W-1:0]         base;
  } lut_entry_t;

  typedef logic signed [KNOT_W-1:0] knot_t;

  typedef struct packed {
    lut_entry_t [NUM_ENTRIES-1:0] entry;
    knot_t      [NUM_SLOTS-1:0]   slot;
  } lut_tables_t;

  // Tables of one function: up to 16 entries, and up to 16 residual groups
  // with their knots 1 to 7. Knots past the last cell of a shape are zero.
  typedef struct packed {
    lut_entry_t [VIEW_ENTRIES-1:0]                entry;
    knot_t      [VIEW_GROUPS-1:0][VIEW_KNOTS-1:0] knot;
  } lut_view_t;

  // Exact results the reduction decides alone
  typedef enum logic [1:0] {
    SPECIAL_NONE    = 2'd0,
    SPECIAL_ZERO    = 2'd1,
    SPECIAL_LARGEST = 2'd2,
    SPECIAL_MASK    = 2'd3
  } lut_special_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
