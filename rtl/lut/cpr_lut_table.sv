// ============================================================================
// cpr_lut_table.sv  Function table flops and their load port
// ============================================================================
module cpr_lut_table
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_lut_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Table words in image order, function by function
  input logic  i_load_valid,
  input logic  i_load_first,
  input func_e i_load_func,
  input word_t i_load_data,

  // A load has started and its last word has not arrived
  output logic o_loading,

  output lut_tables_t o_tables
);

  typedef logic [LOAD_IDX_W-1:0] load_idx_t;

  // ==========================================================================
  // Word count
  // ==========================================================================
  load_idx_t load_idx;
  load_idx_t load_count_r;
  logic      load_last;
  logic      partial_r;
  logic      partial_nxt;
  func_e     load_func_r;

  always_comb begin
    load_idx = i_load_first ? '0 : load_count_r;
    case (i_load_func)
      FUNC_EXP:   load_last = (load_idx == load_idx_t'(table_words(0) - 1));
      FUNC_RECIP: load_last = (load_idx == load_idx_t'(table_words(1) - 1));
      FUNC_RSQRT: load_last = (load_idx == load_idx_t'(table_words(2) - 1));
      default:    load_last = (load_idx == load_idx_t'(table_words(3) - 1));
    endcase
    partial_nxt = partial_r;
    if (i_load_valid) begin
      partial_nxt = !load_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_count_r <= '0;
      partial_r    <= 1'b0;
      load_func_r  <= FUNC_NONE;
    end else begin
      if (i_load_valid) begin
        load_count_r <= load_idx + load_idx_t'(1);
        load_func_r  <= i_load_func;
      end
      partial_r <= partial_nxt;
    end
  end

  assign o_loading = (i_load_valid && !load_last) || partial_r;

  // ==========================================================================
  // Table flops
  // ==========================================================================
  // Each stored field has a fixed item in the image, so a word writes it
  // from fixed bits. Scales exist for SiLU alone, and residual slot 0 of
  // every group is zero and has no flop.
  lut_entry_t [NUM_ENTRIES-1:0] entry_r;
  knot_t      [NUM_SLOTS-1:0]   slot_r;

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_func
    localparam int unsigned ENTRIES = 1 << SHAPE_K[f];
    localparam int unsigned SLOTS   = 1 << (SHAPE_A[f] + SHAPE_B[f]);
    localparam func_e       FUNC    = func_e'(f + 1);

    logic write;
    assign write = i_load_valid && (i_load_func == FUNC);

    for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
      localparam int unsigned WORD = i / ITEMS_PER_WORD;
      localparam int unsigned LANE = i % ITEMS_PER_WORD;

      always_ff @(posedge i_clk) begin
        if (write && load_idx == load_idx_t'(WORD)) begin
          entry_r[ENTRY_BASE[f]+i].base  <= i_load_data[LANE*ITEM_W+:16];
          entry_r[ENTRY_BASE[f]+i].slope <= i_load_data[LANE*ITEM_W+16+:12];
        end
      end

      if (f == 3) begin : g_scale
        always_ff @(posedge i_clk) begin
          if (write && load_idx == load_idx_t'(WORD)) begin
            entry_r[ENTRY_BASE[f]+i].scale <= i_load_data[LANE*ITEM_W+28+:4];
          end
        end
      end else begin : g_no_scale
        assign entry_r[ENTRY_BASE[f]+i].scale = '0;
      end
    end

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      localparam int unsigned ITEM = ENTRIES + k / 4;
      localparam int unsigned WORD = ITEM / ITEMS_PER_WORD;
      localparam int unsigned BIT  = (ITEM % ITEMS_PER_WORD) * ITEM_W + (k % 4) * 8;

      if (k % (1 << SHAPE_B[f]) == 0) begin : g_zero
        assign slot_r[SLOT_BASE[f]+k] = '0;
      end else begin : g_knot
        always_ff @(posedge i_clk) begin
          if (write && load_idx == load_idx_t'(WORD)) begin
            slot_r[SLOT_BASE[f]+k] <= i_load_data[BIT+:8];
          end
        end
      end
    end
  end

  assign o_tables = '{entry: entry_r, slot: slot_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_load_func :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid |-> i_load_func inside {FUNC_EXP, FUNC_RECIP, FUNC_RSQRT, FUNC_SILU});

  a_load_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid && !partial_r |-> i_load_first);

  a_load_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid && partial_r |-> !i_load_first && i_load_func == load_func_r);
`endif

endmodule
