// ============================================================================
// cpr_dma.sv  AXI4 master with strided loads, stores and fetch
// ============================================================================
module cpr_dma
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // AXI4 master
  output logic [AXI_ID_W-1:0]     o_axi_awid,
  output logic [AXI_ADDR_W-1:0]   o_axi_awaddr,
  output logic [AXI_LEN_W-1:0]    o_axi_awlen,
  output logic [AXI_SIZE_W-1:0]   o_axi_awsize,
  output logic [AXI_BURST_W-1:0]  o_axi_awburst,
  output logic                    o_axi_awlock,
  output logic [AXI_CACHE_W-1:0]  o_axi_awcache,
  output logic [AXI_PROT_W-1:0]   o_axi_awprot,
  output logic                    o_axi_awvalid,
  input  logic                    i_axi_awready,
  output logic [AXI_DATA_W-1:0]   o_axi_wdata,
  output logic [AXI_STRB_W-1:0]   o_axi_wstrb,
  output logic                    o_axi_wlast,
  output logic                    o_axi_wvalid,
  input  logic                    i_axi_wready,
  input  logic [AXI_ID_W-1:0]     i_axi_bid,
  input  logic [AXI_RESP_W-1:0]   i_axi_bresp,
  input  logic                    i_axi_bvalid,
  output logic                    o_axi_bready,
  output logic [AXI_ID_W-1:0]     o_axi_arid,
  output logic [AXI_ADDR_W-1:0]   o_axi_araddr,
  output logic [AXI_LEN_W-1:0]    o_axi_arlen,
  output logic [AXI_SIZE_W-1:0]   o_axi_arsize,
  output logic [AXI_BURST_W-1:0]  o_axi_arburst,
  output logic                    o_axi_arlock,
  output logic [AXI_CACHE_W-1:0]  o_axi_arcache,
  output logic [AXI_PROT_W-1:0]   o_axi_arprot,
  output logic                    o_axi_arvalid,
  input  logic                    i_axi_arready,
  input  logic [AXI_ID_W-1:0]     i_axi_rid,
  input  logic [AXI_DATA_W-1:0]   i_axi_rdata,
  input  logic [AXI_RESP_W-1:0]   i_axi_rresp,
  input  logic                    i_axi_rlast,
  input  logic                    i_axi_rvalid,
  output logic                    o_axi_rready,

  // Commands
  input  logic                    i_issue_valid,
  input  dma_issue_t              i_issue,
  output logic                    o_issue_ready,

  // Command fetch
  input  fetch_req_t              i_fetch_req,
  output logic                    o_fetch_req_ready,
  output fetch_rsp_t              o_fetch_rsp,

  // gbuf ports
  output gb_wr_req_t              o_gb_wr_req,
  input  logic                    i_gb_wr_ready,
  input  logic                    i_gb_wr_done,
  output gb_rd_req_t              o_gb_rd_req,
  input  logic                    i_gb_rd_ready,
  input  gb_rd_rsp_t              i_gb_rd_rsp,

  // Tag events and errors
  output tag_event_t              o_release,
  output tag_event_t              o_complete,
  output axi_err_t                o_err,

  // Abort and quiesce
  input  logic                    i_abort,
  input  logic                    i_abort_done,
  input  logic                    i_stop_req,
  output logic                    o_idle,

  // Activity
  output logic                    o_busy,
  output logic                    o_stall
);

  import cpr_dma_pkg::*;

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  logic             slot_free;
  cslot_t           slot;
  logic             start;
  logic             rows_active;
  logic             row_valid;
  dma_row_t         row;
  logic             row_ready;
  logic             split_row_valid;
  dma_row_t         split_row;
  logic             split_row_ready;
  logic [ROW_COUNT_W-1:0] row_count;

  logic             burst_valid;
  dma_burst_t       burst;
  logic             load_ready;
  logic             store_ready;
  logic             all_issued;
  cslot_t           all_issued_slot;
  axi_id_t          next_id;
  logic             split_active;

  logic             fetch_valid;
  dma_fetch_burst_t fetch_burst;
  logic             fetch_ready;
  logic             fetch_done;
  logic             fetch_active;

  logic             word0_valid;
  dma_gb_word_t     word0;
  logic             word1_valid;
  dma_gb_word_t     word1;
  logic             word_pop;
  logic             word_done;
  cslot_t           word_done_slot;

  logic             rd_issue;
  cslot_t           rd_issue_slot;
  logic             rd_retire;
  cslot_t           rd_retire_slot;
  logic             wr_issue;
  logic             aw_sent;
  logic             wr_retire;
  cslot_t           wr_retire_slot;
  logic             read_done;
  cslot_t           read_done_slot;
  logic             empty_done;
  cslot_t           empty_done_slot;

  logic             rd_err_valid;
  dma_err_t         rd_err;
  logic             rd_err_ready;
  logic             wr_err_valid;
  dma_err_t         wr_err;
  logic             wr_err_ready;

  logic             rd_idle;
  logic             wr_idle;
  logic             st_idle;
  logic             gbwr_idle;
  logic             rd_stall;
  logic             wr_stall;
  logic             st_stall;
  logic             gbwr_stall;
  logic             live;
  logic             stop_r;

  // ==========================================================================
  // Stop request
  // ==========================================================================
  // The port is registered before it reaches the issue logic, so the quiesce
  // takes effect one cycle after the input rises.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
    end else begin
      stop_r <= i_stop_req;
    end
  end

  // ==========================================================================
  // Command intake and rows
  // ==========================================================================
  cpr_dma_rows u_rows (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_issue_valid (i_issue_valid),
    .i_issue       (i_issue),
    .o_issue_ready (o_issue_ready),
    .i_slot_free   (slot_free),
    .i_slot        (slot),
    .o_start       (start),
    .o_row_valid   (row_valid),
    .o_row         (row),
    .i_row_ready   (row_ready),
    .i_abort       (i_abort),
    .o_active      (rows_active)
  );

  // The queue's registered flags keep AXI ready inputs out of the path to
  // o_issue_ready.
  cpr_fifo #(
    .WIDTH ($bits(dma_row_t)),
    .DEPTH (ROW_QUEUE_DEPTH)
  ) u_row_queue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (1'b0),
    .i_push_valid (row_valid),
    .o_push_ready (row_ready),
    .i_push_data  (row),
    .o_pop_valid  (split_row_valid),
    .i_pop_ready  (split_row_ready),
    .o_pop_data   (split_row),
    .o_count      (row_count)
  );

  cpr_dma_split u_split (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_row_valid       (split_row_valid),
    .i_row             (split_row),
    .o_row_ready       (split_row_ready),
    .o_burst_valid     (burst_valid),
    .o_burst           (burst),
    .i_load_ready      (load_ready),
    .i_store_ready     (store_ready),
    .o_all_issued      (all_issued),
    .o_all_issued_slot (all_issued_slot),
    .o_next_id         (next_id),
    .i_abort           (i_abort),
    .i_abort_done      (i_abort_done),
    .o_active          (split_active)
  );

  cpr_dma_fetch u_fetch (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_fetch_req       (i_fetch_req),
    .o_fetch_req_ready (o_fetch_req_ready),
    .o_burst_valid     (fetch_valid),
    .o_burst           (fetch_burst),
    .i_burst_ready     (fetch_ready),
    .i_burst_done      (fetch_done),
    .i_next_id         (next_id),
    .o_active          (fetch_active)
  );

  // ==========================================================================
  // Read path
  // ==========================================================================
  assign o_axi_arsize  = AXI_SIZE_W'(WORD_OFS_W);
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arlock  = 1'b0;
  assign o_axi_arcache = AXI_CACHE_NC_BUF;
  assign o_axi_arprot  = AXI_PROT_DATA;

  cpr_dma_rd u_rd (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_load_valid   (burst_valid && !burst.store),
    .i_load         (burst),
    .o_load_ready   (load_ready),
    .i_fetch_valid  (fetch_valid),
    .i_fetch        (fetch_burst),
    .o_fetch_ready  (fetch_ready),
    .i_stop         (stop_r),
    .o_axi_arid     (o_axi_arid),
    .o_axi_araddr   (o_axi_araddr),
    .o_axi_arlen    (o_axi_arlen),
    .o_axi_arvalid  (o_axi_arvalid),
    .i_axi_arready  (i_axi_arready),
    .i_axi_rid      (i_axi_rid),
    .i_axi_rdata    (i_axi_rdata),
    .i_axi_rresp    (i_axi_rresp),
    .i_axi_rlast    (i_axi_rlast),
    .i_axi_rvalid   (i_axi_rvalid),
    .o_axi_rready   (o_axi_rready),
    .o_fetch_rsp    (o_fetch_rsp),
    .o_fetch_done   (fetch_done),
    .o_word0_valid  (word0_valid),
    .o_word0        (word0),
    .o_word1_valid  (word1_valid),
    .o_word1        (word1),
    .i_word_pop     (word_pop),
    .o_issue        (rd_issue),
    .o_issue_slot   (rd_issue_slot),
    .o_retire       (rd_retire),
    .o_retire_slot  (rd_retire_slot),
    .o_err_valid    (rd_err_valid),
    .o_err          (rd_err),
    .i_err_ready    (rd_err_ready),
    .i_abort_done   (i_abort_done),
    .o_idle         (rd_idle),
    .o_stall        (rd_stall)
  );

  cpr_dma_gbwr u_gbwr (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_word0_valid (word0_valid),
    .i_word0       (word0),
    .i_word1_valid (word1_valid),
    .i_word1       (word1),
    .o_pop         (word_pop),
    .o_gb_wr_req   (o_gb_wr_req),
    .i_gb_wr_ready (i_gb_wr_ready),
    .i_gb_wr_done  (i_gb_wr_done),
    .o_done        (word_done),
    .o_done_slot   (word_done_slot),
    .o_idle        (gbwr_idle),
    .o_stall       (gbwr_stall)
  );

  // ==========================================================================
  // Write path
  // ==========================================================================
  assign o_axi_awsize  = AXI_SIZE_W'(WORD_OFS_W);
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = AXI_CACHE_NC_BUF;
  assign o_axi_awprot  = AXI_PROT_DATA;

  cpr_dma_wr u_wr (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_store_valid  (burst_valid && burst.store),
    .i_store        (burst),
    .o_store_ready  (store_ready),
    .i_stop         (stop_r),
    .o_axi_awid     (o_axi_awid),
    .o_axi_awaddr   (o_axi_awaddr),
    .o_axi_awlen    (o_axi_awlen),
    .o_axi_awvalid  (o_axi_awvalid),
    .i_axi_awready  (i_axi_awready),
    .i_axi_bid      (i_axi_bid),
    .i_axi_bresp    (i_axi_bresp),
    .i_axi_bvalid   (i_axi_bvalid),
    .o_axi_bready   (o_axi_bready),
    .o_issue        (wr_issue),
    .o_aw_sent      (aw_sent),
    .o_retire       (wr_retire),
    .o_retire_slot  (wr_retire_slot),
    .o_err_valid    (wr_err_valid),
    .o_err          (wr_err),
    .i_err_ready    (wr_err_ready),
    .o_idle         (wr_idle),
    .o_stall        (wr_stall)
  );

  cpr_dma_st u_st (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_burst_valid     (wr_issue),
    .i_burst           (burst),
    .i_aw_sent         (aw_sent),
    .o_gb_rd_req       (o_gb_rd_req),
    .i_gb_rd_ready     (i_gb_rd_ready),
    .i_gb_rd_rsp       (i_gb_rd_rsp),
    .o_axi_wdata       (o_axi_wdata),
    .o_axi_wstrb       (o_axi_wstrb),
    .o_axi_wlast       (o_axi_wlast),
    .o_axi_wvalid      (o_axi_wvalid),
    .i_axi_wready      (i_axi_wready),
    .o_read_done       (read_done),
    .o_read_done_slot  (read_done_slot),
    .o_empty_done      (empty_done),
    .o_empty_done_slot (empty_done_slot),
    .o_idle            (st_idle),
    .o_stall           (st_stall)
  );

  // ==========================================================================
  // Command tracking
  // ==========================================================================
  cpr_dma_track u_track (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .o_free            (slot_free),
    .o_free_slot       (slot),
    .i_start           (start),
    .i_start_tag       (i_issue.tag),
    .i_start_store     (i_issue.cmd.store),
    .i_all_issued      (all_issued),
    .i_all_issued_slot (all_issued_slot),
    .i_rd_issue        (rd_issue),
    .i_rd_issue_slot   (rd_issue_slot),
    .i_rd_retire       (rd_retire),
    .i_rd_retire_slot  (rd_retire_slot),
    .i_words           (RD_WORDS_W'(word0_valid) + RD_WORDS_W'(word1_valid)),
    .i_words_slot      (word0.cslot),
    .i_word_done       (word_done),
    .i_word_done_slot  (word_done_slot),
    .i_wr_issue        (wr_issue),
    .i_wr_issue_slot   (burst.cslot),
    .i_wr_retire       (wr_retire),
    .i_wr_retire_slot  (wr_retire_slot),
    .i_read_done       (read_done),
    .i_read_done_slot  (read_done_slot),
    .i_empty_done      (empty_done),
    .i_empty_done_slot (empty_done_slot),
    .o_release         (o_release),
    .o_complete        (o_complete),
    .o_live            (live)
  );

  // ==========================================================================
  // Error reports
  // ==========================================================================
  logic     err_turn_r;
  logic     take_wr_err;

  assign take_wr_err  = wr_err_valid && (!rd_err_valid || err_turn_r);
  assign wr_err_ready = take_wr_err;
  assign rd_err_ready = rd_err_valid && !take_wr_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err.valid <= 1'b0;
      err_turn_r  <= 1'b0;
    end else begin
      o_err.valid <= rd_err_valid || wr_err_valid;
      if (rd_err_valid && wr_err_valid) begin
        err_turn_r <= !err_turn_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_wr_err) begin
      o_err.tag  <= wr_err.tag;
      o_err.id   <= wr_err.id;
      o_err.addr <= wr_err.addr;
      o_err.resp <= wr_err.resp;
    end else begin
      o_err.tag  <= rd_err.tag;
      o_err.id   <= rd_err.id;
      o_err.addr <= rd_err.addr;
      o_err.resp <= rd_err.resp;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  logic idle_r;
  logic quiet;

  // A fetch request or read address held back by the stop request has no
  // burst in flight and does not keep the engine from going idle. A held read
  // address goes out as soon as the stop request falls, so the acknowledge
  // drops in that cycle.
  assign quiet = rd_idle && wr_idle && st_idle && gbwr_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= stop_r && quiet;
    end
  end

  assign o_idle  = idle_r && stop_r;
  assign o_busy  = live || rows_active || split_active || fetch_active || !quiet ||
                   row_valid || (row_count != '0);
  assign o_stall = rd_stall || wr_stall || st_stall || gbwr_stall ||
                   (burst_valid && !(burst.store ? store_ready : load_ready));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  a_err_valid_tag : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err.valid |-> o_err.resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});

  a_arsize : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> o_axi_arburst == AXI_BURST_INCR && o_axi_arsize == AXI_SIZE_W'(WORD_OFS_W));

  a_idle_quiet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid);

  a_word_slots : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word1_valid && word0_valid |-> word0.cslot == word1.cslot);
  // verilog_format: on

endmodule
