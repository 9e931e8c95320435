// ============================================================================
// cpr_dma_wr.sv  AW issue and write response tracking
// ============================================================================
module cpr_dma_wr
  import cpr_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Store bursts
  input  logic                    i_store_valid,
  // Data path fields of the shared burst type go to the store path instead
  /* verilator lint_off UNUSEDSIGNAL */
  input  dma_burst_t              i_store,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                    o_store_ready,
  input  logic                    i_stop,

  // AXI write address
  output logic [AXI_ID_W-1:0]     o_axi_awid,
  output logic [AXI_ADDR_W-1:0]   o_axi_awaddr,
  output logic [AXI_LEN_W-1:0]    o_axi_awlen,
  output logic                    o_axi_awvalid,
  input  logic                    i_axi_awready,

  // AXI write response
  input  logic [AXI_ID_W-1:0]     i_axi_bid,
  input  logic [AXI_RESP_W-1:0]   i_axi_bresp,
  input  logic                    i_axi_bvalid,
  output logic                    o_axi_bready,

  // Store data path
  output logic                    o_issue,
  output logic                    o_aw_sent,

  // Command bookkeeping
  output logic                    o_retire,
  output cslot_t                  o_retire_slot,

  // Error reports
  output logic                    o_err_valid,
  output dma_err_t                o_err,
  input  logic                    i_err_ready,

  output logic                    o_idle,
  output logic                    o_stall
);

  localparam int unsigned ERR_DEPTH = 4;
  localparam int unsigned PTR_W = WR_SLOT_W + 1;

  typedef logic [WR_SLOT_W-1:0] wslot_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // ==========================================================================
  // Write slots and per-ID order
  // ==========================================================================
  dma_wr_desc_t             desc_r   [AXI_MAX_WR];
  logic [AXI_MAX_WR-1:0]    free_r;
  wslot_t                   order_r  [AXI_NUM_IDS][AXI_MAX_WR];
  ptr_t                     wr_ptr_r [AXI_NUM_IDS];
  ptr_t                     rd_ptr_r [AXI_NUM_IDS];

  wslot_t                   alloc;
  logic                     load;

  always_comb begin
    alloc = '0;
    for (int s = AXI_MAX_WR - 1; s >= 0; s--) begin
      if (free_r[s]) begin
        alloc = wslot_t'(s);
      end
    end
  end

  assign o_store_ready = !i_stop && (free_r != '0) &&
                         (!o_axi_awvalid || i_axi_awready);
  assign load          = i_store_valid && o_store_ready;
  assign o_issue       = load;

  // ==========================================================================
  // AW channel
  // ==========================================================================
  logic                   aw_valid_r;
  axi_id_t                aw_id_r;
  beat_addr_t             aw_beat_r;
  len_t                   aw_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (load) begin
      aw_valid_r <= 1'b1;
    end else if (i_axi_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      aw_id_r   <= i_store.id;
      aw_beat_r <= i_store.beat;
      aw_len_r  <= i_store.len;
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid    = aw_id_r;
  assign o_axi_awaddr  = {aw_beat_r, WORD_OFS_W'(0)};
  assign o_axi_awlen   = AXI_LEN_W'(aw_len_r);
  assign o_aw_sent     = aw_valid_r && i_axi_awready;

  // ==========================================================================
  // B channel
  // ==========================================================================
  logic                   bready_r;
  logic                   b_valid_r;
  axi_id_t                b_id_r;
  axi_resp_e              b_resp_r;
  wslot_t                 b_slot;
  dma_wr_desc_t           b_desc;
  logic                   err_push;
  logic                   err_push_ready;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count_nxt;
  dma_err_t               b_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      bready_r  <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid && bready_r;
      bready_r  <= err_count_nxt <= 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid && bready_r) begin
      b_id_r   <= i_axi_bid;
      b_resp_r <= axi_resp_e'(i_axi_bresp);
    end
  end

  assign o_axi_bready  = bready_r;
  assign b_slot        = order_r[b_id_r][rd_ptr_r[b_id_r][WR_SLOT_W-1:0]];
  assign b_desc        = desc_r[b_slot];
  assign o_retire      = b_valid_r;
  assign o_retire_slot = b_desc.cslot;
  assign err_push      = b_valid_r && b_resp_r[1];
  assign err_count_nxt = err_count + ($bits(err_count))'(err_push) -
                         ($bits(err_count))'(o_err_valid && i_err_ready);

  assign b_err.tag  = b_desc.tag;
  assign b_err.id   = b_id_r;
  assign b_err.addr = {b_desc.beat, WORD_OFS_W'(0)};
  assign b_err.resp = b_resp_r;

  // ==========================================================================
  // Slot bookkeeping
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      for (int i = 0; i < AXI_NUM_IDS; i++) begin
        wr_ptr_r[i] <= '0;
        rd_ptr_r[i] <= '0;
      end
    end else begin
      if (load) begin
        free_r[alloc]          <= 1'b0;
        wr_ptr_r[i_store.id]   <= wr_ptr_r[i_store.id] + 1'b1;
      end
      if (b_valid_r) begin
        free_r[b_slot]   <= 1'b1;
        rd_ptr_r[b_id_r] <= rd_ptr_r[b_id_r] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      desc_r[alloc].beat  <= i_store.beat;
      desc_r[alloc].cslot <= i_store.cslot;
      desc_r[alloc].tag   <= i_store.tag;
      order_r[i_store.id][wr_ptr_r[i_store.id][WR_SLOT_W-1:0]] <= alloc;
    end
  end

  cpr_fifo #(
    .WIDTH ($bits(dma_err_t)),
    .DEPTH (ERR_DEPTH)
  ) u_err_fifo (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (1'b0),
    .i_push_valid (err_push),
    .o_push_ready (err_push_ready),
    .i_push_data  (b_err),
    .o_pop_valid  (o_err_valid),
    .i_pop_ready  (i_err_ready),
    .o_pop_data   (o_err),
    .o_count      (err_count)
  );

  // ==========================================================================
  // Status
  // ==========================================================================
  assign o_idle  = (free_r == '1) && !aw_valid_r && !b_valid_r && !o_err_valid;
  assign o_stall = (o_axi_awvalid && !i_axi_awready) || (i_axi_bvalid && !bready_r) ||
                   (i_store_valid && (free_r == '0));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  a_aw_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid &&
      $stable(o_axi_awid) && $stable(o_axi_awaddr) && $stable(o_axi_awlen));

  a_aw_len : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> o_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS));

  a_aw_page : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> in_page(o_axi_awaddr[WORD_OFS_W+:PAGE_OFS_W], o_axi_awlen));

  a_b_live : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> rd_ptr_r[b_id_r] != wr_ptr_r[b_id_r] && !free_r[b_slot]);

  a_err_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_push |-> err_push_ready);

  a_no_load_when_stopped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |-> !load);
  // verilog_format: on

endmodule
