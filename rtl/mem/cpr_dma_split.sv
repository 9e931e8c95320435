// ============================================================================
// cpr_dma_split.sv  Row to AXI burst splitter with ID rotation
// ============================================================================
module cpr_dma_split
  import cpr_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,

  // Rows
  input  logic        i_row_valid,
  input  dma_row_t    i_row,
  output logic        o_row_ready,

  // Bursts to the read and write paths
  output logic        o_burst_valid,
  output dma_burst_t  o_burst,
  input  logic        i_load_ready,
  input  logic        i_store_ready,

  // Command bookkeeping
  output logic        o_all_issued,
  output cslot_t      o_all_issued_slot,

  output axi_id_t     o_next_id,
  input  logic        i_abort,
  input  logic        i_abort_done,
  output logic        o_active
);

  // Bursts end on a boundary of AXI_MAX_BEATS beats, which divides a page, so
  // no burst can cross a 4 KB boundary.

  // ==========================================================================
  // Current row
  // ==========================================================================
  logic        row_valid_r;
  // The row's start and length are consumed on load
  /* verilator lint_off UNUSEDSIGNAL */
  dma_row_t    row_r;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_addr_t  beat_r;
  beats_t      remain_r;
  gaddr_t      gaddr_r;
  logic        first_r;
  axi_id_t     id_r;
  axi_id_t     rot_r;

  logic [LEN_W:0] to_boundary;
  logic        short_row;
  len_t        len;
  logic        handshake;
  logic        drop;
  logic        row_done;
  logic        load_row;

  assign to_boundary = (LEN_W + 1)'(AXI_MAX_BEATS) - {1'b0, beat_r[LEN_W-1:0]};
  assign short_row   = remain_r <= beats_t'(to_boundary);
  assign len         = short_row ? len_t'(remain_r - beats_t'(1)) : len_t'(to_boundary - 1'b1);

  assign drop        = row_valid_r && (i_abort || row_r.drop);
  assign handshake   = o_burst_valid && (row_r.store ? i_store_ready : i_load_ready);
  assign row_done    = drop || (handshake && short_row);
  assign load_row    = !row_valid_r || row_done;
  assign o_row_ready = load_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else if (load_row) begin
      row_valid_r <= i_row_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_row && i_row_valid) begin
      row_r    <= i_row;
      beat_r   <= i_row.beat;
      remain_r <= i_row.beats;
      gaddr_r  <= i_row.gaddr;
      first_r  <= 1'b1;
    end else if (handshake) begin
      beat_r   <= {beat_r[BEAT_ADDR_W-1:LEN_W] + 1'b1, LEN_W'(0)};
      remain_r <= remain_r - beats_t'(to_boundary);
      gaddr_r  <= gaddr_r + gaddr_t'(to_boundary);
      first_r  <= 1'b0;
    end
  end

  // ==========================================================================
  // ID rotation
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_done) begin
      rot_r <= '0;
    end else if (handshake && first_r) begin
      rot_r <= rot_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handshake && first_r) begin
      id_r <= rot_r;
    end
  end

  assign o_next_id = rot_r;

  // ==========================================================================
  // Burst
  // ==========================================================================
  always_comb begin
    o_burst            = '0;
    o_burst.beat       = beat_r;
    o_burst.len        = len;
    o_burst.id         = first_r ? rot_r : id_r;
    o_burst.first      = first_r;
    o_burst.last       = short_row;
    o_burst.last_cmd   = short_row && row_r.last;
    o_burst.store      = row_r.store;
    o_burst.cslot      = row_r.cslot;
    o_burst.tag        = row_r.tag;
    o_burst.gaddr      = gaddr_r;
    o_burst.ofs        = row_r.ofs;
    o_burst.tail       = row_r.tail;
    o_burst.end_ofs    = row_r.end_ofs;
    o_burst.extra_word = row_r.extra_word;
    o_burst.nread      = {1'b0, len} + 1'b1 - (LEN_W + 1)'(short_row && row_r.extra_beat);
  end

  assign o_burst_valid     = row_valid_r && !i_abort && !row_r.drop;
  assign o_all_issued      = row_valid_r && row_r.last && row_done;
  assign o_all_issued_slot = row_r.cslot;
  assign o_active          = row_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  a_no_page_cross : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_burst_valid |-> in_page(o_burst.beat[PAGE_OFS_W-1:0], AXI_LEN_W'(o_burst.len)));

  a_burst_boundary : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_burst_valid |-> in_block(o_burst.beat[LEN_W-1:0], AXI_LEN_W'(o_burst.len)));

  a_remain_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_valid_r |-> remain_r != '0);

  a_nread_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_burst_valid |-> o_burst.nread <= o_burst.len + 1);
  // verilog_format: on

endmodule
