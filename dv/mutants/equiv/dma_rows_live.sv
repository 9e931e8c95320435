// ============================================================================
// dma_rows_live.sv  DMA with free inputs and row-walker invariants
// ============================================================================
// Every DMA input but the clock and reset is left undriven here and made a
// free input by the proof script.
module dma_rows_live
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  output logic [6:0] o_bad
);

  logic [AXI_ID_W-1:0]   o_axi_awid;
  logic [AXI_ADDR_W-1:0] o_axi_awaddr;
  logic [7:0]            o_axi_awlen;
  logic [2:0]            o_axi_awsize;
  logic [1:0]            o_axi_awburst;
  logic                  o_axi_awlock;
  logic [3:0]            o_axi_awcache;
  logic [2:0]            o_axi_awprot;
  logic                  o_axi_awvalid;
  logic                  i_axi_awready;
  logic [AXI_DATA_W-1:0] o_axi_wdata;
  logic [AXI_STRB_W-1:0] o_axi_wstrb;
  logic                  o_axi_wlast;
  logic                  o_axi_wvalid;
  logic                  i_axi_wready;
  logic [AXI_ID_W-1:0]   i_axi_bid;
  logic [1:0]            i_axi_bresp;
  logic                  i_axi_bvalid;
  logic                  o_axi_bready;
  logic [AXI_ID_W-1:0]   o_axi_arid;
  logic [AXI_ADDR_W-1:0] o_axi_araddr;
  logic [7:0]            o_axi_arlen;
  logic [2:0]            o_axi_arsize;
  logic [1:0]            o_axi_arburst;
  logic                  o_axi_arlock;
  logic [3:0]            o_axi_arcache;
  logic [2:0]            o_axi_arprot;
  logic                  o_axi_arvalid;
  logic                  i_axi_arready;
  logic [AXI_ID_W-1:0]   i_axi_rid;
  logic [AXI_DATA_W-1:0] i_axi_rdata;
  logic [1:0]            i_axi_rresp;
  logic                  i_axi_rlast;
  logic                  i_axi_rvalid;
  logic                  o_axi_rready;
  logic                  i_issue_valid;
  dma_issue_t            i_issue;
  logic                  o_issue_ready;
  fetch_req_t            i_fetch_req;
  logic                  o_fetch_req_ready;
  fetch_rsp_t            o_fetch_rsp;
  gb_wr_req_t            o_gb_wr_req;
  logic                  i_gb_wr_ready;
  logic                  i_gb_wr_done;
  gb_rd_req_t            o_gb_rd_req;
  logic                  i_gb_rd_ready;
  gb_rd_rsp_t            i_gb_rd_rsp;
  tag_event_t            o_release;
  tag_event_t            o_complete;
  axi_err_t              o_err;
  logic                  i_abort;
  logic                  i_abort_done;
  logic                  i_stop_req;
  logic                  o_idle;
  logic                  o_busy;
  logic                  o_stall;

  cpr_dma u_dma (.*);

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // While the row walker is active, the last row of its command has not
  // reached the burst generator, so the command's slot is live and not fully
  // issued. Every row in the geometry stage, the row queue and the burst
  // generator belongs to such a slot, and no row follows a last row of its
  // own slot. Together these are inductive. Bit 0 alone means that o_busy
  // does not depend on o_active of the row walker.
  logic     active;
  cslot_t   cslot;
  logic     [NUM_CSLOTS-1:0] live;
  logic     [NUM_CSLOTS-1:0] issued;
  logic     [NUM_CSLOTS-1:0] released;
  dma_row_t geo;
  dma_row_t split;
  dma_row_t queued [2];
  logic     [1:0] held;
  logic     [1:0] count;
  logic     rd_ptr;
  logic     wr_ptr;

  assign active   = u_dma.u_rows.active_r;
  assign cslot    = u_dma.u_rows.cslot_r;
  assign live     = u_dma.u_track.valid_r;
  assign issued   = u_dma.u_track.issued_r;
  assign released = u_dma.u_track.released_r;
  assign geo      = u_dma.u_rows.geo_r;
  assign split    = u_dma.u_split.row_r;
  assign queued[0] = dma_row_t'(u_dma.u_row_queue.mem_r[0]);
  assign queued[1] = dma_row_t'(u_dma.u_row_queue.mem_r[1]);
  assign count    = u_dma.u_row_queue.count_r;
  assign rd_ptr   = u_dma.u_row_queue.rd_ptr_r;
  assign wr_ptr   = u_dma.u_row_queue.wr_ptr_r;
  assign held[0]  = (count == 2'd2) || (count == 2'd1 && rd_ptr == 1'b0);
  assign held[1]  = (count == 2'd2) || (count == 2'd1 && rd_ptr == 1'b1);

  function automatic logic row_bad(logic valid, dma_row_t row);
    return valid && (!live[row.cslot] || issued[row.cslot] ||
                     (row.last && active && row.cslot == cslot));
  endfunction

  // A last row of a slot is followed by no other row of that slot
  function automatic logic order_bad(logic older_valid, dma_row_t older, logic younger_valid,
                                     dma_row_t younger);
    return older_valid && younger_valid && older.last && older.cslot == younger.cslot;
  endfunction

  logic     first_valid;
  logic     second_valid;
  dma_row_t first;
  dma_row_t second;

  assign first_valid  = count != 2'd0;
  assign second_valid = count == 2'd2;
  assign first        = queued[rd_ptr];
  assign second       = queued[!rd_ptr];

  logic queue_bad;
  logic slot_bad;
  logic order;

  assign queue_bad = (count > 2'd2) || (wr_ptr != (rd_ptr ^ count[0])) ||
                     (u_dma.u_row_queue.push_ready_r && count == 2'd2) ||
                     (u_dma.u_row_queue.pop_valid_r != (count != 2'd0));
  assign slot_bad  = |(live & released & ~issued);

  assign order = order_bad(u_dma.u_split.row_valid_r, split, first_valid, first) ||
                 order_bad(u_dma.u_split.row_valid_r, split, second_valid, second) ||
                 order_bad(u_dma.u_split.row_valid_r, split, u_dma.u_rows.geo_valid_r, geo) ||
                 order_bad(first_valid, first, second_valid, second) ||
                 order_bad(first_valid, first, u_dma.u_rows.geo_valid_r, geo) ||
                 order_bad(second_valid, second, u_dma.u_rows.geo_valid_r, geo);

  assign o_bad[0] = active && (!live[cslot] || issued[cslot]);
  assign o_bad[1] = slot_bad;
  assign o_bad[2] = queue_bad;
  assign o_bad[3] = row_bad(u_dma.u_rows.geo_valid_r, geo);
  assign o_bad[4] = row_bad(held[0], queued[0]) || row_bad(held[1], queued[1]);
  assign o_bad[5] = row_bad(u_dma.u_split.row_valid_r, split);
  assign o_bad[6] = order;

endmodule
