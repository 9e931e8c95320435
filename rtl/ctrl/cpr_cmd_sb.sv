// ============================================================================
// cpr_cmd_sb.sv  gbuf region scoreboard
// ============================================================================
module cpr_cmd_sb
  import cpr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Hazard check of the command at issue
  input  region_set_t i_rd_regions,
  input  region_set_t i_wr_regions,
  output logic        o_hazard,

  // Allocation at issue
  input logic i_alloc,
  input tag_t i_alloc_tag,

  // Release and abort flush, any number of tags a cycle
  input logic [NUM_TAGS-1:0] i_clear,

  // State summary
  output logic [NUM_TAGS-1:0] o_held,
  output logic                o_empty
);

  localparam int unsigned NUM_SETS = $bits(region_set_t);

  typedef logic [NUM_TAGS-1:0] tag_mask_t;

  // ==========================================================================
  // State
  // ==========================================================================
  // The reader summary per region is registered, so that the hazard check
  // sees one AND-OR level and the 33-input OR.
  logic      [NUM_SETS-1:0] writer_valid_r;
  tag_t                     writer_tag_r   [NUM_SETS];
  tag_mask_t                reader_r       [NUM_SETS];
  logic      [NUM_SETS-1:0] reader_any_r;

  logic      [NUM_SETS-1:0] writer_valid_nxt;
  tag_t                     writer_tag_nxt [NUM_SETS];
  tag_mask_t                reader_nxt     [NUM_SETS];
  logic      [NUM_SETS-1:0] reader_any_nxt;

  // ==========================================================================
  // Hazard check
  // ==========================================================================
  // Read after write and write after write against the writer, write after
  // read against any reader. Readers share a region.
  logic [NUM_SETS-1:0] conflict;

  assign conflict = (i_rd_regions & writer_valid_r) |
                    (i_wr_regions & (writer_valid_r | reader_any_r));
  assign o_hazard = |conflict;

  // ==========================================================================
  // Allocation and release
  // ==========================================================================
  tag_mask_t alloc_mask;

  assign alloc_mask = i_alloc ? (tag_mask_t'(1) << i_alloc_tag) : '0;

  always_comb begin
    for (int r = 0; r < NUM_SETS; r++) begin
      writer_valid_nxt[r] = writer_valid_r[r] && !i_clear[writer_tag_r[r]];
      writer_tag_nxt[r]   = writer_tag_r[r];
      reader_nxt[r]       = reader_r[r] & ~i_clear;

      if (i_wr_regions[r] && i_alloc) begin
        writer_valid_nxt[r] = 1'b1;
        writer_tag_nxt[r]   = i_alloc_tag;
      end
      if (i_rd_regions[r]) begin
        reader_nxt[r] = reader_nxt[r] | alloc_mask;
      end

      // The allocation joins after the OR, off the path from the check
      reader_any_nxt[r] = (|(reader_r[r] & ~i_clear)) || (i_rd_regions[r] && i_alloc);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_valid_r <= '0;
      reader_any_r   <= '0;
      for (int r = 0; r < NUM_SETS; r++) begin
        reader_r[r] <= '0;
      end
    end else begin
      writer_valid_r <= writer_valid_nxt;
      reader_any_r   <= reader_any_nxt;
      for (int r = 0; r < NUM_SETS; r++) begin
        reader_r[r] <= reader_nxt[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_SETS; r++) begin
      writer_tag_r[r] <= writer_tag_nxt[r];
    end
  end

  // ==========================================================================
  // State summary
  // ==========================================================================
  always_comb begin
    o_held = '0;
    for (int r = 0; r < NUM_SETS; r++) begin
      o_held = o_held | reader_r[r];
      if (writer_valid_r[r]) begin
        o_held[writer_tag_r[r]] = 1'b1;
      end
    end
  end

  assign o_empty = (writer_valid_r == '0) && (reader_any_r == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  tag_mask_t clear_q;

  always_ff @(posedge i_clk) begin
    clear_q <= i_rst_n ? i_clear : '0;
  end

  a_alloc_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !o_hazard);

  a_alloc_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !o_held[i_alloc_tag] && !i_clear[i_alloc_tag]);

  for (genvar r = 0; r < NUM_SETS; r++) begin : g_region_sva
    // A region has one writer, and no reader other than that writer
    a_writer_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writer_valid_r[r] |-> (reader_r[r] & ~(tag_mask_t'(1) << writer_tag_r[r])) == '0);

    a_reader_summary :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reader_any_r[r] == (reader_r[r] != '0));

    a_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reader_r[r] & clear_q) == '0 && !(writer_valid_r[r] && clear_q[writer_tag_r[r]]));
  end

  // Commands in flight with the region sets they issued with
  tag_mask_t   busy_q;
  region_set_t busy_rd_q      [NUM_TAGS];
  region_set_t busy_wr_q      [NUM_TAGS];
  logic        hazard_expected;
  logic        pair_conflict;
  tag_mask_t   held_expected;

  always_ff @(posedge i_clk) begin
    busy_q <= i_rst_n ? ((busy_q & ~i_clear) | alloc_mask) : '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (alloc_mask[t]) begin
        busy_rd_q[t] <= i_rd_regions;
        busy_wr_q[t] <= i_wr_regions;
      end
    end
  end

  always_comb begin
    hazard_expected = 1'b0;
    pair_conflict   = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      held_expected[t] = busy_q[t] && ((busy_rd_q[t] | busy_wr_q[t]) != '0);
      if (busy_q[t] && (((i_rd_regions & busy_wr_q[t]) != '0) ||
                        ((i_wr_regions & (busy_wr_q[t] | busy_rd_q[t])) != '0))) begin
        hazard_expected = 1'b1;
      end
      for (int u = 0; u < NUM_TAGS; u++) begin
        if (t != u && busy_q[t] && busy_q[u] &&
            ((busy_wr_q[t] & (busy_wr_q[u] | busy_rd_q[u])) != '0)) begin
          pair_conflict = 1'b1;
        end
      end
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !busy_q[i_alloc_tag]);

  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pair_conflict);

  a_hazard_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_rd_regions, i_wr_regions}) |-> o_hazard == hazard_expected);

  a_held_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_held == held_expected && o_empty == (held_expected == '0));
`endif

endmodule
