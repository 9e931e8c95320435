// ============================================================================
// cpr_dma_track.sv  Per-command burst counters and tag events
// ============================================================================
module cpr_dma_track
  import cpr_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Slot allocation
  output logic                        o_free,
  output cslot_t                      o_free_slot,
  input  logic                        i_start,
  input  tag_t                        i_start_tag,
  input  logic                        i_start_store,

  // Burst generator
  input  logic                        i_all_issued,
  input  cslot_t                      i_all_issued_slot,

  // Loads
  input  logic                        i_rd_issue,
  input  cslot_t                      i_rd_issue_slot,
  input  logic                        i_rd_retire,
  input  cslot_t                      i_rd_retire_slot,
  input  logic       [RD_WORDS_W-1:0] i_words,
  input  cslot_t                      i_words_slot,
  input  logic                        i_word_done,
  input  cslot_t                      i_word_done_slot,

  // Stores
  input  logic                        i_wr_issue,
  input  cslot_t                      i_wr_issue_slot,
  input  logic                        i_wr_retire,
  input  cslot_t                      i_wr_retire_slot,
  input  logic                        i_read_done,
  input  cslot_t                      i_read_done_slot,
  input  logic                        i_empty_done,
  input  cslot_t                      i_empty_done_slot,

  // Events
  output tag_event_t                  o_release,
  output tag_event_t                  o_complete,
  output logic                        o_live
);

  // A read stays counted for the three realignment stages after its AXI slot
  // is freed.
  localparam int unsigned RD_LIMIT = AXI_MAX_RD + 3;
  localparam int unsigned RD_CNT_W = $clog2(RD_LIMIT + 1);
  localparam int unsigned WR_CNT_W = $clog2(AXI_MAX_WR + 1);
  localparam int unsigned WORD_CNT_W = $clog2(WQ_DEPTH + WR_FLIGHT + 1);

  // ==========================================================================
  // Slot table
  // ==========================================================================
  logic [NUM_CSLOTS-1:0]  valid_r;
  logic [NUM_CSLOTS-1:0]  store_r;
  logic [NUM_CSLOTS-1:0]  issued_r;
  logic [NUM_CSLOTS-1:0]  released_r;
  tag_t                   tag_r      [NUM_CSLOTS];
  logic [RD_CNT_W-1:0]    reads_r    [NUM_CSLOTS];
  logic [WORD_CNT_W-1:0]  words_r    [NUM_CSLOTS];
  logic [WR_CNT_W-1:0]    writes_r   [NUM_CSLOTS];
  logic [WR_CNT_W-1:0]    gbreads_r  [NUM_CSLOTS];

  logic [NUM_CSLOTS-1:0]  can_release;
  logic [NUM_CSLOTS-1:0]  can_complete;
  logic                   rel_any;
  logic                   cmp_any;
  cslot_t                 rel_slot;
  cslot_t                 cmp_slot;

  always_comb begin
    o_free      = 1'b0;
    o_free_slot = '0;
    rel_any     = 1'b0;
    rel_slot    = '0;
    cmp_any     = 1'b0;
    cmp_slot    = '0;
    for (int s = NUM_CSLOTS - 1; s >= 0; s--) begin
      can_release[s]  = valid_r[s] && issued_r[s] && !released_r[s] &&
                        (store_r[s] ? (gbreads_r[s] == '0) :
                                      (reads_r[s] == '0) && (words_r[s] == '0));
      can_complete[s] = valid_r[s] && released_r[s] && (writes_r[s] == '0);
      if (!valid_r[s]) begin
        o_free      = 1'b1;
        o_free_slot = cslot_t'(s);
      end
      if (can_release[s]) begin
        rel_any  = 1'b1;
        rel_slot = cslot_t'(s);
      end
      if (can_complete[s]) begin
        cmp_any  = 1'b1;
        cmp_slot = cslot_t'(s);
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // A store counts its bursts twice: once until the gbuf data of the burst is
  // back (gbreads_r) and once until its write response (writes_r).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      issued_r   <= '0;
      released_r <= '0;
    end else begin
      for (int s = 0; s < NUM_CSLOTS; s++) begin
        if (i_start && (o_free_slot == cslot_t'(s))) begin
          valid_r[s]    <= 1'b1;
          issued_r[s]   <= 1'b0;
          released_r[s] <= 1'b0;
        end else begin
          if (i_all_issued && (i_all_issued_slot == cslot_t'(s))) begin
            issued_r[s] <= 1'b1;
          end
          if (rel_any && (rel_slot == cslot_t'(s))) begin
            released_r[s] <= 1'b1;
          end
          if (cmp_any && (cmp_slot == cslot_t'(s))) begin
            valid_r[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_CSLOTS; s++) begin
      if (i_start && o_free && (o_free_slot == cslot_t'(s))) begin
        store_r[s]   <= i_start_store;
        tag_r[s]     <= i_start_tag;
        reads_r[s]   <= '0;
        words_r[s]   <= '0;
        writes_r[s]  <= '0;
        gbreads_r[s] <= '0;
      end else begin
        reads_r[s] <= reads_r[s] +
                      RD_CNT_W'(i_rd_issue && (i_rd_issue_slot == cslot_t'(s))) -
                      RD_CNT_W'(i_rd_retire && (i_rd_retire_slot == cslot_t'(s)));
        words_r[s] <= words_r[s] +
                      ((i_words_slot == cslot_t'(s)) ? WORD_CNT_W'(i_words) : '0) -
                      WORD_CNT_W'(i_word_done && (i_word_done_slot == cslot_t'(s)));
        writes_r[s] <= writes_r[s] +
                       WR_CNT_W'(i_wr_issue && (i_wr_issue_slot == cslot_t'(s))) -
                       WR_CNT_W'(i_wr_retire && (i_wr_retire_slot == cslot_t'(s)));
        gbreads_r[s] <= gbreads_r[s] +
                        WR_CNT_W'(i_wr_issue && (i_wr_issue_slot == cslot_t'(s))) -
                        WR_CNT_W'(i_read_done && (i_read_done_slot == cslot_t'(s))) -
                        WR_CNT_W'(i_empty_done && (i_empty_done_slot == cslot_t'(s)));
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_release.valid  <= 1'b0;
      o_complete.valid <= 1'b0;
    end else begin
      o_release.valid  <= rel_any;
      o_complete.valid <= cmp_any;
    end
  end

  always_ff @(posedge i_clk) begin
    o_release.tag  <= tag_r[rel_slot];
    o_complete.tag <= tag_r[cmp_slot];
  end

  assign o_live = valid_r != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  for (genvar s = 0; s < NUM_CSLOTS; s++) begin : g_check
    a_reads_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[s] |-> reads_r[s] <= RD_CNT_W'(RD_LIMIT));
    a_writes_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[s] |-> writes_r[s] <= WR_CNT_W'(AXI_MAX_WR) &&
                     gbreads_r[s] <= WR_CNT_W'(AXI_MAX_WR));
    a_words_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[s] |-> words_r[s] <= WORD_CNT_W'(WQ_DEPTH + WR_FLIGHT));
    a_complete_after_release : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      can_complete[s] |-> released_r[s]);
  end

  a_events_live : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rd_issue |-> valid_r[i_rd_issue_slot] && !issued_r[i_rd_issue_slot]) and
    (i_wr_issue |-> valid_r[i_wr_issue_slot] && !issued_r[i_wr_issue_slot]) and
    (i_rd_retire |-> valid_r[i_rd_retire_slot]) and
    (i_wr_retire |-> valid_r[i_wr_retire_slot]) and
    (i_word_done |-> valid_r[i_word_done_slot]) and
    (i_read_done |-> valid_r[i_read_done_slot]) and
    (i_empty_done |-> valid_r[i_empty_done_slot]) and
    (i_all_issued |-> valid_r[i_all_issued_slot]));

  a_start_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> o_free);

  a_release_differs : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_any && cmp_any |-> rel_slot != cmp_slot);
  // verilog_format: on

endmodule
