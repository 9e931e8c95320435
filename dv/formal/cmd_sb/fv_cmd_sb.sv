// ============================================================================
// fv_cmd_sb.sv  Proof harness of the region scoreboard
// ============================================================================
module fv_cmd_sb
  import cpr_pkg::*;
(
  input logic                i_clk,
  input logic                i_rst_n,
  input region_set_t         i_rd_regions,
  input region_set_t         i_wr_regions,
  input logic                i_alloc,
  input tag_t                i_alloc_tag,
  input logic [NUM_TAGS-1:0] i_clear
);

  localparam int unsigned NUM_SETS = $bits(region_set_t);

  logic                hazard;
  logic [NUM_TAGS-1:0] held;
  logic                empty;

  cpr_cmd_sb u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rd_regions(i_rd_regions),
    .i_wr_regions(i_wr_regions),
    .o_hazard    (hazard),
    .i_alloc     (i_alloc),
    .i_alloc_tag (i_alloc_tag),
    .i_clear     (i_clear),
    .o_held      (held),
    .o_empty     (empty)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // Commands in flight
  // ==========================================================================
  // Each tag holds the region sets it was issued with until it is cleared
  logic        [NUM_TAGS-1:0] busy_r;
  region_set_t                rd_r   [NUM_TAGS];
  region_set_t                wr_r   [NUM_TAGS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        busy_r[t] <= (busy_r[t] && !i_clear[t]) || (i_alloc && i_alloc_tag == tag_t'(t));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (i_alloc && i_alloc_tag == tag_t'(t)) begin
        rd_r[t] <= i_rd_regions;
        wr_r[t] <= i_wr_regions;
      end
    end
  end

  // Hazard table of the specification: RAW, WAW and WAR against every
  // command in flight, readers share
  logic expected_hazard;

  always_comb begin
    expected_hazard = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (busy_r[t] && (((i_rd_regions & wr_r[t]) != '0) ||
                        ((i_wr_regions & (wr_r[t] | rd_r[t])) != '0))) begin
        expected_hazard = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  // A command is allocated only without a hazard and on a free tag that is
  // not cleared in the same cycle.
  always_comb begin
    if (i_rst_n && i_alloc) begin
      assume (!hazard);
      assume ((busy_r & (NUM_TAGS)'(1) << i_alloc_tag) == '0);
      assume ((i_clear & (NUM_TAGS)'(1) << i_alloc_tag) == '0);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic conflict_pair;
  logic expected_empty;

  always_comb begin
    conflict_pair  = 1'b0;
    expected_empty = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (busy_r[t] && ((rd_r[t] | wr_r[t]) != '0)) begin
        expected_empty = 1'b0;
      end
      for (int u = 0; u < NUM_TAGS; u++) begin
        if (t != u && busy_r[t] && busy_r[u] && ((wr_r[t] & (wr_r[u] | rd_r[u])) != '0)) begin
          conflict_pair = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // Exclusive ownership: no two commands in flight conflict on a region
      assert (!conflict_pair);

      // A hazard exactly when a command in flight conflicts, so a released
      // region frees at once
      assert (hazard == expected_hazard);

      // A tag is held exactly while it is in flight with a region
      for (int t = 0; t < NUM_TAGS; t++) begin
        assert (held[t] == (busy_r[t] && ((rd_r[t] | wr_r[t]) != '0)));
      end
      assert (empty == expected_empty);
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The scoreboard state matches the commands in flight region by region.
  // These make the properties above provable by induction of depth one.
  always_comb begin
    if (started_r && i_rst_n) begin
      for (int r = 0; r < NUM_SETS; r++) begin
        logic any_writer;
        any_writer = 1'b0;
        for (int t = 0; t < NUM_TAGS; t++) begin
          assert (u_dut.reader_r[r][t] == (busy_r[t] && rd_r[t][r]));
          any_writer = any_writer || (busy_r[t] && wr_r[t][r]);
        end
        assert (u_dut.writer_valid_r[r] == any_writer);
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (busy_r[t] && wr_r[t][r]) begin
            assert (u_dut.writer_tag_r[r] == tag_t'(t));
            assert ((u_dut.reader_r[r] & ~((NUM_TAGS)'(1) << t)) == '0);
          end
        end
        assert (u_dut.reader_any_r[r] == (u_dut.reader_r[r] != '0));
      end
    end
  end

endmodule
