// ============================================================================
// cpr_dma_rd.sv  AR issue, R return and load realignment
// ============================================================================
module cpr_dma_rd
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Bursts
  input  logic                    i_load_valid,
  // Store-only fields of the shared burst type are unused here
  /* verilator lint_off UNUSEDSIGNAL */
  input  dma_burst_t              i_load,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                    o_load_ready,
  input  logic                    i_fetch_valid,
  input  dma_fetch_burst_t        i_fetch,
  output logic                    o_fetch_ready,
  input  logic                    i_stop,

  // AXI read address
  output logic [AXI_ID_W-1:0]     o_axi_arid,
  output logic [AXI_ADDR_W-1:0]   o_axi_araddr,
  output logic [AXI_LEN_W-1:0]    o_axi_arlen,
  output logic                    o_axi_arvalid,
  input  logic                    i_axi_arready,

  // AXI read data
  input  logic [AXI_ID_W-1:0]     i_axi_rid,
  input  logic [AXI_DATA_W-1:0]   i_axi_rdata,
  input  logic [AXI_RESP_W-1:0]   i_axi_rresp,
  input  logic                    i_axi_rlast,
  input  logic                    i_axi_rvalid,
  output logic                    o_axi_rready,

  // Fetch responses
  output fetch_rsp_t              o_fetch_rsp,
  output logic                    o_fetch_done,

  // Realigned words for the gbuf
  output logic                    o_word0_valid,
  output dma_gb_word_t            o_word0,
  output logic                    o_word1_valid,
  output dma_gb_word_t            o_word1,
  input  logic                    i_word_pop,

  // Command bookkeeping
  output logic                    o_issue,
  output cslot_t                  o_issue_slot,
  output logic                    o_retire,
  output cslot_t                  o_retire_slot,

  // Error reports
  output logic                    o_err_valid,
  output dma_err_t                o_err,
  input  logic                    i_err_ready,

  input  logic                    i_abort_done,
  output logic                    o_idle,
  output logic                    o_stall
);

  localparam int unsigned ERR_DEPTH = 4;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PTR_W = RD_SLOT_W + 1;

  typedef logic [RD_SLOT_W-1:0] rslot_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // ==========================================================================
  // Read slots and per-ID order
  // ==========================================================================
  dma_rd_desc_t             desc_r   [AXI_MAX_RD];
  logic [AXI_MAX_RD-1:0]    free_r;
  rslot_t                   order_r  [AXI_NUM_IDS][AXI_MAX_RD];
  ptr_t                     wr_ptr_r [AXI_NUM_IDS];
  ptr_t                     rd_ptr_r [AXI_NUM_IDS];
  rslot_t                   head_r   [AXI_NUM_IDS];
  rslot_t                   head_nxt [AXI_NUM_IDS];

  rslot_t                   alloc;
  logic                     can_load;
  logic                     load_fetch;
  logic                     load_data;
  logic                     load;
  axi_id_t                  load_id;
  dma_rd_desc_t             load_desc;
  logic                     skid_valid_r;

  always_comb begin
    alloc = '0;
    for (int s = AXI_MAX_RD - 1; s >= 0; s--) begin
      if (free_r[s]) begin
        alloc = rslot_t'(s);
      end
    end
  end

  // Command fetch goes ahead of data reads. A burst is taken while the
  // second entry of the AR slice is empty, so the AR ready input only moves
  // the slice and never reaches the slot selection.
  assign can_load      = !i_stop && (free_r != '0) && !skid_valid_r;
  assign o_fetch_ready = can_load;
  assign o_load_ready  = can_load && !i_fetch_valid;
  assign load_fetch    = i_fetch_valid && can_load;
  assign load_data     = i_load_valid && o_load_ready;
  assign load          = load_fetch || load_data;
  assign load_id       = load_fetch ? i_fetch.id : i_load.id;

  always_comb begin
    load_desc            = '0;
    load_desc.fetch      = load_fetch;
    load_desc.fetch_last = i_fetch.last;
    load_desc.beat       = load_fetch ? i_fetch.beat : i_load.beat;
    load_desc.first      = i_load.first;
    load_desc.last       = i_load.last;
    load_desc.cslot      = i_load.cslot;
    load_desc.tag        = i_load.tag;
    load_desc.gaddr      = i_load.gaddr;
    load_desc.ofs        = i_load.ofs;
    load_desc.tail       = i_load.tail;
    load_desc.extra_word = i_load.extra_word;
  end

  // ==========================================================================
  // AR channel
  // ==========================================================================
  // Two-entry register slice. While the stop request is high an entry that
  // has not yet been shown on the port is held back, and it does not count
  // as outstanding.
  typedef struct packed {
    axi_id_t    id;
    beat_addr_t beat;
    len_t       len;
    rslot_t     slot;
  } ar_entry_t;

  logic                   ar_valid_r;
  logic                   ar_shown_r;
  ar_entry_t              ar_r;
  ar_entry_t              skid_r;
  ar_entry_t              ar_load;
  logic                   ar_accept;
  logic                   ar_open;
  logic [AXI_MAX_RD-1:0]  ar_held;

  assign ar_load.id   = load_id;
  assign ar_load.beat = load_desc.beat;
  assign ar_load.len  = load_fetch ? i_fetch.len : i_load.len;
  assign ar_load.slot = alloc;

  assign o_axi_arvalid = ar_valid_r && (ar_shown_r || !i_stop);
  assign ar_accept     = o_axi_arvalid && i_axi_arready;
  assign ar_open       = !ar_valid_r || ar_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r   <= 1'b0;
      ar_shown_r   <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (ar_open) begin
        ar_valid_r   <= skid_valid_r || load;
        skid_valid_r <= 1'b0;
      end else if (load) begin
        skid_valid_r <= 1'b1;
      end
      ar_shown_r <= o_axi_arvalid && !i_axi_arready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_open) begin
      ar_r <= skid_valid_r ? skid_r : ar_load;
    end
    if (!skid_valid_r) begin
      skid_r <= ar_load;
    end
  end

  always_comb begin
    ar_held = '0;
    if (ar_valid_r && !o_axi_arvalid) begin
      ar_held[ar_r.slot] = 1'b1;
    end
    if (skid_valid_r) begin
      ar_held[skid_r.slot] = 1'b1;
    end
  end

  assign o_axi_arid    = ar_r.id;
  assign o_axi_araddr  = {ar_r.beat, WORD_OFS_W'(0)};
  assign o_axi_arlen   = AXI_LEN_W'(ar_r.len);
  assign o_issue       = load_data;
  assign o_issue_slot  = i_load.cslot;

  // ==========================================================================
  // R input stage
  // ==========================================================================
  logic                   rready_r;
  logic                   r_take;
  logic                   a_valid_r;
  axi_id_t                a_id_r;
  word_t                  a_data_r;
  axi_resp_e              a_resp_r;
  logic                   a_last_r;

  assign r_take       = i_axi_rvalid && rready_r;
  assign o_axi_rready = rready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= r_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      a_id_r   <= i_axi_rid;
      a_data_r <= i_axi_rdata;
      a_resp_r <= axi_resp_e'(i_axi_rresp);
      a_last_r <= i_axi_rlast;
    end
  end

  // ==========================================================================
  // Descriptor stage
  // ==========================================================================
  // The read slot of a beat is found in stage A and its descriptor is
  // registered beside the beat in stage D, so that the row state below starts
  // from a register rather than from the slot and descriptor selects.
  rslot_t                 a_slot;
  logic                   a_retire_burst;
  logic                   d_valid_r;
  axi_id_t                d_id_r;
  word_t                  d_data_r;
  axi_resp_e              d_resp_r;
  logic                   d_last_r;
  dma_rd_desc_t           d_desc_r;

  assign a_slot         = head_r[a_id_r];
  assign a_retire_burst = a_valid_r && a_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      d_id_r   <= a_id_r;
      d_data_r <= a_data_r;
      d_resp_r <= a_resp_r;
      d_last_r <= a_last_r;
      d_desc_r <= desc_r[a_slot];
    end
  end

  // ==========================================================================
  // Beat decode
  // ==========================================================================
  // All bursts of a row share an ID, so the per-ID carry holds the previous
  // beat of the same row whatever the other IDs return in between.
  logic [AXI_NUM_IDS-1:0] start_r;
  axi_resp_e              err_r   [AXI_NUM_IDS];
  gaddr_t                 gnext_r [AXI_NUM_IDS];
  word_t                  carry_r [AXI_NUM_IDS];

  logic                   d_row_first;
  logic                   d_row_last;
  logic                   d_main;
  logic                   d_extra;
  gaddr_t                 d_base;
  gaddr_t                 d_base_inc;
  logic [WORD_BYTES-1:0]  d_keep;
  logic                   d_error;
  axi_resp_e              d_err_resp;
  logic                   d_err_push;
  logic                   d_retire_burst;

  assign d_row_first    = start_r[d_id_r] && d_desc_r.first;
  assign d_row_last     = d_last_r && d_desc_r.last;
  assign d_main         = (d_desc_r.ofs == '0) || !d_row_first;
  assign d_extra        = (d_desc_r.ofs != '0) && d_row_last && d_desc_r.extra_word;
  assign d_base         = d_row_first ? d_desc_r.gaddr : gnext_r[d_id_r];
  assign d_base_inc     = d_base + 1'b1;
  assign d_retire_burst = d_valid_r && d_last_r;

  always_comb begin
    for (int i = 0; i < WORD_BYTES; i++) begin
      d_keep[i] = (d_desc_r.tail == '0) || (ofs_t'(i) < d_desc_r.tail);
    end
  end

  assign d_error    = (err_r[d_id_r] != AXI_RESP_OKAY) || d_resp_r[1];
  assign d_err_resp = (err_r[d_id_r] != AXI_RESP_OKAY) ? err_r[d_id_r] : d_resp_r;
  assign d_err_push = d_retire_burst && d_error && !d_desc_r.fetch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_done) begin
      start_r <= '1;
      for (int i = 0; i < AXI_NUM_IDS; i++) begin
        err_r[i] <= AXI_RESP_OKAY;
      end
    end else if (d_valid_r) begin
      start_r[d_id_r] <= d_last_r;
      if (d_last_r) begin
        err_r[d_id_r] <= AXI_RESP_OKAY;
      end else if (err_r[d_id_r] == AXI_RESP_OKAY && d_resp_r[1]) begin
        err_r[d_id_r] <= d_resp_r;
      end
    end
  end

  // A fetch burst can sit between two bursts of a row on the same ID, so its
  // beats leave the row state alone.
  always_ff @(posedge i_clk) begin
    if (d_valid_r && !d_desc_r.fetch) begin
      carry_r[d_id_r] <= d_data_r;
      gnext_r[d_id_r] <= d_main ? d_base_inc : d_base;
    end
  end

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
        free_r[alloc]     <= 1'b0;
        wr_ptr_r[load_id] <= wr_ptr_r[load_id] + 1'b1;
      end
      if (a_retire_burst) begin
        free_r[a_slot]   <= 1'b1;
        rd_ptr_r[a_id_r] <= rd_ptr_r[a_id_r] + 1'b1;
      end
    end
  end

  // The head of each ID's order is kept in a register, so that the beat
  // decode starts from a 4:1 mux rather than the order array.
  always_comb begin
    for (int i = 0; i < AXI_NUM_IDS; i++) begin
      ptr_t depth;
      depth       = wr_ptr_r[i] - rd_ptr_r[i];
      head_nxt[i] = head_r[i];
      if (a_retire_burst && (a_id_r == axi_id_t'(i))) begin
        if (depth > ptr_t'(1)) begin
          head_nxt[i] = order_r[i][rd_ptr_r[i][RD_SLOT_W-1:0]+1'b1];
        end else if (load && (load_id == axi_id_t'(i))) begin
          head_nxt[i] = alloc;
        end
      end else if (load && (load_id == axi_id_t'(i)) && (depth == '0)) begin
        head_nxt[i] = alloc;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    if (load) begin
      desc_r[alloc] <= load_desc;
      order_r[load_id][wr_ptr_r[load_id][RD_SLOT_W-1:0]] <= alloc;
    end
  end

  // ==========================================================================
  // Fetch responses
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fetch_rsp.valid <= 1'b0;
    end else begin
      o_fetch_rsp.valid <= d_valid_r && d_desc_r.fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    o_fetch_rsp.last <= d_last_r && d_desc_r.fetch_last;
    o_fetch_rsp.id   <= d_id_r;
    o_fetch_rsp.resp <= d_resp_r;
    o_fetch_rsp.data <= d_data_r;
  end

  assign o_fetch_done = d_retire_burst && d_desc_r.fetch;

  // ==========================================================================
  // Realignment pipeline
  // ==========================================================================
  // Stage B holds the beat beside its predecessor, stage C the coarse shift.
  // The low half of the shifted pair is the word that completes with this
  // beat, the high half the row's final word when the beat also ends it.
  logic                   b_valid_r;
  logic                   b_main_r;
  logic                   b_extra_r;
  logic                   b_hi_r;
  logic                   b_retire_r;
  cslot_t                 b_cslot_r;
  gaddr_t                 b_main_addr_r;
  gaddr_t                 b_extra_addr_r;
  logic [WORD_BYTES-1:0]  b_main_keep_r;
  logic [WORD_BYTES-1:0]  b_extra_keep_r;
  ofs_t                   b_ofs_r;
  logic [2*WORD_W-1:0]    b_pair_r;
  logic [2*WORD_W-1:0]    b_coarse;

  logic                   c_valid_r;
  logic                   c_main_r;
  logic                   c_extra_r;
  logic                   c_hi_r;
  logic                   c_retire_r;
  cslot_t                 c_cslot_r;
  gaddr_t                 c_main_addr_r;
  gaddr_t                 c_extra_addr_r;
  logic [WORD_BYTES-1:0]  c_main_keep_r;
  logic [WORD_BYTES-1:0]  c_extra_keep_r;
  ofs_t                   c_ofs_r;
  logic [2*WORD_W-1:0]    c_pair_r;
  logic [2*WORD_W-1:0]    c_fine;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      b_valid_r <= d_valid_r;
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_main_r       <= d_main && !d_desc_r.fetch;
    b_extra_r      <= d_extra && !d_desc_r.fetch;
    b_hi_r         <= d_desc_r.ofs == '0;
    b_retire_r     <= d_retire_burst && !d_desc_r.fetch;
    b_cslot_r      <= d_desc_r.cslot;
    b_main_addr_r  <= d_base;
    b_extra_addr_r <= d_main ? d_base_inc : d_base;
    b_main_keep_r  <= (d_row_last && !d_extra) ? d_keep : '1;
    b_extra_keep_r <= d_keep;
    b_ofs_r        <= d_desc_r.ofs;
    b_pair_r       <= {d_data_r, carry_r[d_id_r]};
  end

  always_comb begin
    b_coarse = b_pair_r;
    for (int b = FINE_BITS; b < WORD_OFS_W; b++) begin
      if (b_ofs_r[b]) begin
        b_coarse = b_coarse >> (8 << b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    c_main_r       <= b_main_r;
    c_extra_r      <= b_extra_r;
    c_hi_r         <= b_hi_r;
    c_retire_r     <= b_retire_r;
    c_cslot_r      <= b_cslot_r;
    c_main_addr_r  <= b_main_addr_r;
    c_extra_addr_r <= b_extra_addr_r;
    c_main_keep_r  <= b_main_keep_r;
    c_extra_keep_r <= b_extra_keep_r;
    c_ofs_r        <= b_ofs_r;
    c_pair_r       <= b_coarse;
  end

  always_comb begin
    c_fine = c_pair_r;
    for (int b = 0; b < FINE_BITS; b++) begin
      if (c_ofs_r[b]) begin
        c_fine = c_fine >> (8 << b);
      end
    end
  end

  always_comb begin
    o_word0       = '0;
    o_word1       = '0;
    o_word0.cslot = c_cslot_r;
    o_word1.cslot = c_cslot_r;
    o_word0.addr  = c_main_addr_r;
    o_word1.addr  = c_extra_addr_r;
    for (int i = 0; i < WORD_BYTES; i++) begin
      o_word0.data[BYTE_W*i+:BYTE_W] =
          c_main_keep_r[i] ?
          (c_hi_r ? c_fine[WORD_W+BYTE_W*i+:BYTE_W] : c_fine[BYTE_W*i+:BYTE_W]) : '0;
      o_word1.data[BYTE_W*i+:BYTE_W] =
          c_extra_keep_r[i] ? c_fine[WORD_W+BYTE_W*i+:BYTE_W] : '0;
    end
  end

  assign o_word0_valid = c_valid_r && c_main_r;
  assign o_word1_valid = c_valid_r && c_extra_r;
  assign o_retire      = c_valid_r && c_retire_r;
  assign o_retire_slot = c_cslot_r;

  // ==========================================================================
  // Return credits
  // ==========================================================================
  // Every accepted beat reserves two queue entries until stage C shows how
  // many it used, so that the pipeline never has to stall.
  logic [WQ_CNT_W-1:0]    resv_r;
  logic [WQ_CNT_W-1:0]    resv_nxt;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count_nxt;
  logic                   err_push_ready;
  logic                   err_pop;

  always_comb begin
    resv_nxt = resv_r;
    if (r_take) begin
      resv_nxt = resv_nxt + WQ_CNT_W'(2);
    end
    if (c_valid_r) begin
      resv_nxt = resv_nxt - WQ_CNT_W'(2) + WQ_CNT_W'(o_word0_valid) + WQ_CNT_W'(o_word1_valid);
    end
    if (i_word_pop) begin
      resv_nxt = resv_nxt - 1'b1;
    end
    err_count_nxt = err_count + ($bits(err_count))'(d_err_push) - ($bits(err_count))'(err_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r   <= '0;
      rready_r <= 1'b0;
    end else begin
      resv_r   <= resv_nxt;
      rready_r <= (resv_nxt <= WQ_CNT_W'(WQ_DEPTH - 2)) && (err_count_nxt <= 1);
    end
  end

  // ==========================================================================
  // Error reports
  // ==========================================================================
  dma_err_t d_err;

  assign d_err.tag  = d_desc_r.tag;
  assign d_err.id   = d_id_r;
  assign d_err.addr = {d_desc_r.beat, WORD_OFS_W'(0)};
  assign d_err.resp = d_err_resp;
  assign err_pop    = o_err_valid && i_err_ready;

  cpr_fifo #(
    .WIDTH ($bits(dma_err_t)),
    .DEPTH (ERR_DEPTH)
  ) u_err_fifo (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (1'b0),
    .i_push_valid (d_err_push),
    .o_push_ready (err_push_ready),
    .i_push_data  (d_err),
    .o_pop_valid  (o_err_valid),
    .i_pop_ready  (i_err_ready),
    .o_pop_data   (o_err),
    .o_count      (err_count)
  );

  // ==========================================================================
  // Status
  // ==========================================================================
  assign o_idle  = ((free_r | ar_held) == '1) && !o_axi_arvalid && !a_valid_r &&
                   !d_valid_r && !b_valid_r && !c_valid_r && !o_err_valid;
  assign o_stall = (o_axi_arvalid && !i_axi_arready) || (i_axi_rvalid && !rready_r) ||
                   ((i_load_valid || i_fetch_valid) && (free_r == '0));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  a_ar_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid &&
      $stable(o_axi_arid) && $stable(o_axi_araddr) && $stable(o_axi_arlen));

  a_ar_len : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> o_axi_arlen < AXI_LEN_W'(AXI_MAX_BEATS));

  a_ar_page : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> in_page(o_axi_araddr[WORD_OFS_W+:PAGE_OFS_W], o_axi_arlen));

  a_r_live : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_valid_r |-> rd_ptr_r[a_id_r] != wr_ptr_r[a_id_r] && !free_r[a_slot] &&
                  a_slot == order_r[a_id_r][rd_ptr_r[a_id_r][RD_SLOT_W-1:0]]);

  a_order_depth : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> ptr_t'(wr_ptr_r[load_id] - rd_ptr_r[load_id]) < ptr_t'(AXI_MAX_RD));

  a_resv_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resv_r <= WQ_CNT_W'(WQ_DEPTH));

  a_err_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_err_push |-> err_push_ready);

  a_no_load_when_stopped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |-> !load);

  a_no_new_ar_when_stopped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !ar_shown_r |-> !i_stop);

  a_skid_behind_output : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r |-> ar_valid_r);

  a_held_slots_taken : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ar_held & free_r) == '0);
  // verilog_format: on

endmodule
