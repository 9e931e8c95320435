// ============================================================================
// cpr_dma_st.sv  Store data path from gbuf reads to W beats
// ============================================================================
module cpr_dma_st
  import cpr_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Store bursts as their AW is loaded
  input  logic                    i_burst_valid,
  input  dma_burst_t              i_burst,
  input  logic                    i_aw_sent,

  // gbuf read port
  output gb_rd_req_t              o_gb_rd_req,
  input  logic                    i_gb_rd_ready,
  input  gb_rd_rsp_t              i_gb_rd_rsp,

  // AXI write data
  output logic [AXI_DATA_W-1:0]   o_axi_wdata,
  output logic [AXI_STRB_W-1:0]   o_axi_wstrb,
  output logic                    o_axi_wlast,
  output logic                    o_axi_wvalid,
  input  logic                    i_axi_wready,

  // Command bookkeeping
  output logic                    o_read_done,
  output cslot_t                  o_read_done_slot,
  output logic                    o_empty_done,
  output cslot_t                  o_empty_done_slot,

  output logic                    o_idle,
  output logic                    o_stall
);

  localparam int unsigned QPTR_W = WR_SLOT_W + 1;
  localparam int unsigned RB_CNT_W = $clog2(SQ_DEPTH + 1);
  localparam int unsigned AW_CNT_W = $clog2(AXI_MAX_WR + 1);

  typedef logic [QPTR_W-1:0] qptr_t;

  // ==========================================================================
  // Burst queue
  // ==========================================================================
  // The gbuf reader and the W former walk the same queue with their own read
  // pointers. An entry lives until the W former has taken its last beat.
  dma_burst_t     queue_r [AXI_MAX_WR];
  qptr_t          push_ptr_r;
  qptr_t          read_ptr_r;
  qptr_t          form_ptr_r;

  always_ff @(posedge i_clk) begin
    if (i_burst_valid) begin
      queue_r[push_ptr_r[WR_SLOT_W-1:0]] <= i_burst;
    end
  end

  // ==========================================================================
  // gbuf reader
  // ==========================================================================
  // The reader and the former each use part of the queued burst
  /* verilator lint_off UNUSEDSIGNAL */
  dma_burst_t           rd_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 rd_avail;
  logic [LEN_W:0]       rd_count_r;
  gaddr_t               rd_addr_r;
  qptr_t                rd_next_ptr;
  logic                 rd_advance;
  logic                 rd_grant;
  logic                 rd_last;
  logic                 rd_empty_burst;
  logic [RB_CNT_W-1:0]  resv_r;
  logic                 rb_pop;

  assign rd_burst       = queue_r[read_ptr_r[WR_SLOT_W-1:0]];
  assign rd_avail       = read_ptr_r != push_ptr_r;
  assign rd_empty_burst = rd_avail && (rd_burst.nread == '0);
  assign rd_last        = (rd_count_r + 1'b1) == rd_burst.nread;

  assign o_gb_rd_req.valid = rd_avail && (rd_burst.nread != '0) &&
                             (resv_r < RB_CNT_W'(SQ_DEPTH));
  assign o_gb_rd_req.addr  = rd_addr_r;
  assign rd_grant          = o_gb_rd_req.valid && i_gb_rd_ready;

  // The read address is kept in a register so that the port sees no adder.
  // An entry pushed where the reader stands supplies its start directly.
  assign rd_advance  = rd_empty_burst || (rd_grant && rd_last);
  assign rd_next_ptr = read_ptr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (rd_advance) begin
      if (rd_next_ptr == push_ptr_r) begin
        rd_addr_r <= i_burst.gaddr;
      end else begin
        rd_addr_r <= queue_r[rd_next_ptr[WR_SLOT_W-1:0]].gaddr;
      end
    end else if (rd_grant) begin
      rd_addr_r <= rd_addr_r + 1'b1;
    end else if (!rd_avail) begin
      rd_addr_r <= i_burst.gaddr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r <= '0;
      rd_count_r <= '0;
      resv_r     <= '0;
    end else begin
      if (rd_advance) begin
        read_ptr_r <= rd_next_ptr;
        rd_count_r <= '0;
      end else if (rd_grant) begin
        rd_count_r <= rd_count_r + 1'b1;
      end
      resv_r <= resv_r + RB_CNT_W'(rd_grant) - RB_CNT_W'(rb_pop);
    end
  end

  assign o_empty_done      = rd_empty_burst;
  assign o_empty_done_slot = rd_burst.cslot;

  // Reads in flight, matched to their data in order. The gbuf returns data a
  // fixed time after its bank grant, which may come later than acceptance.
  localparam int unsigned LINE_W = 1 + $bits(cslot_t);

  logic              line_valid;
  logic [LINE_W-1:0] line_head;
  logic              line_push_ready;
  // The reservations already bound the reads in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SQ_DEPTH+1)-1:0] line_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cpr_fifo #(
    .WIDTH (LINE_W),
    .DEPTH (SQ_DEPTH)
  ) u_line_fifo (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (1'b0),
    .i_push_valid (rd_grant),
    .o_push_ready (line_push_ready),
    .i_push_data  ({rd_last, rd_burst.cslot}),
    .o_pop_valid  (line_valid),
    .i_pop_ready  (i_gb_rd_rsp.valid),
    .o_pop_data   (line_head),
    .o_count      (line_count)
  );

  assign o_read_done      = i_gb_rd_rsp.valid && line_head[LINE_W-1];
  assign o_read_done_slot = line_head[LINE_W-2:0];

  // ==========================================================================
  // Return buffer
  // ==========================================================================
  logic                 rb_valid;
  word_t                rb_data;
  logic                 rb_push_ready;
  logic [RB_CNT_W-1:0]  rb_count;

  cpr_fifo #(
    .WIDTH (WORD_W),
    .DEPTH (SQ_DEPTH)
  ) u_return (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (1'b0),
    .i_push_valid (i_gb_rd_rsp.valid),
    .o_push_ready (rb_push_ready),
    .i_push_data  (i_gb_rd_rsp.data),
    .o_pop_valid  (rb_valid),
    .i_pop_ready  (rb_pop),
    .o_pop_data   (rb_data),
    .o_count      (rb_count)
  );

  // ==========================================================================
  // W beat former
  // ==========================================================================
  // Beat m of a row takes its high lanes from word m and its low lanes from
  // word m-1, held in prev_r. The row's last beat can need no new word.
  /* verilator lint_off UNUSEDSIGNAL */
  dma_burst_t             fm_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   fm_avail;
  len_t                   fm_beat_r;
  logic [LEN_W:0]         fm_words_r;
  logic                   fm_started_r;
  logic [AW_CNT_W-1:0]    aw_count_r;
  word_t                  prev_r;
  logic                   fm_need;
  logic                   fm_go;
  logic                   fm_last;
  logic [WORD_BYTES-1:0]  fm_strb;

  logic                   f_valid_r;
  logic                   f_last_r;
  logic [WORD_BYTES-1:0]  f_strb_r;
  ofs_t                   f_ofs_r;
  logic [2*WORD_W-1:0]    f_pair_r;
  logic [2*WORD_W-1:0]    f_coarse;

  logic                   s_valid_r;
  logic                   s_last_r;
  logic [WORD_BYTES-1:0]  s_strb_r;
  ofs_t                   s_ofs_r;
  logic [2*WORD_W-1:0]    s_pair_r;
  logic [2*WORD_W-1:0]    s_fine;

  logic                   w_valid_r;
  logic                   w_last_r;
  logic [WORD_BYTES-1:0]  w_strb_r;
  word_t                  w_data_r;

  logic                   w_ready;
  logic                   s_ready;
  logic                   f_ready;

  assign w_ready = !w_valid_r || i_axi_wready;
  assign s_ready = !s_valid_r || w_ready;
  assign f_ready = !f_valid_r || s_ready;

  assign fm_burst = queue_r[form_ptr_r[WR_SLOT_W-1:0]];
  assign fm_avail = form_ptr_r != push_ptr_r;
  assign fm_need  = fm_words_r < fm_burst.nread;
  assign fm_last  = fm_beat_r == fm_burst.len;
  assign fm_go    = fm_avail && f_ready && (fm_started_r || (aw_count_r != '0)) &&
                    (!fm_need || rb_valid);
  assign rb_pop   = fm_go && fm_need;

  always_comb begin
    for (int i = 0; i < WORD_BYTES; i++) begin
      fm_strb[i] = 1'b1;
      if (fm_burst.first && (fm_beat_r == '0) && (ofs_t'(i) < fm_burst.ofs)) begin
        fm_strb[i] = 1'b0;
      end
      if (fm_burst.last && fm_last && (fm_burst.end_ofs != '0) &&
          (ofs_t'(i) >= fm_burst.end_ofs)) begin
        fm_strb[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      form_ptr_r   <= '0;
      push_ptr_r   <= '0;
      fm_beat_r    <= '0;
      fm_words_r   <= '0;
      fm_started_r <= 1'b0;
      aw_count_r   <= '0;
    end else begin
      push_ptr_r <= push_ptr_r + qptr_t'(i_burst_valid);
      aw_count_r <= aw_count_r + AW_CNT_W'(i_aw_sent) -
                    AW_CNT_W'(fm_go && !fm_started_r);
      if (fm_go) begin
        if (fm_last) begin
          form_ptr_r   <= form_ptr_r + 1'b1;
          fm_beat_r    <= '0;
          fm_words_r   <= '0;
          fm_started_r <= 1'b0;
        end else begin
          fm_beat_r    <= fm_beat_r + 1'b1;
          fm_words_r   <= fm_words_r + (LEN_W + 1)'(fm_need);
          fm_started_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_pop) begin
      prev_r <= rb_data;
    end
  end

  // ==========================================================================
  // Shift pipeline
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
      s_valid_r <= 1'b0;
      w_valid_r <= 1'b0;
    end else begin
      if (f_ready) begin
        f_valid_r <= fm_go;
      end
      if (s_ready) begin
        s_valid_r <= f_valid_r;
      end
      if (w_ready) begin
        w_valid_r <= s_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fm_go) begin
      f_last_r <= fm_last;
      f_strb_r <= fm_strb;
      f_ofs_r  <= fm_burst.ofs;
      f_pair_r <= {fm_need ? rb_data : '0, prev_r};
    end
    if (s_ready && f_valid_r) begin
      s_last_r <= f_last_r;
      s_strb_r <= f_strb_r;
      s_ofs_r  <= f_ofs_r;
      s_pair_r <= f_coarse;
    end
    if (w_ready && s_valid_r) begin
      w_last_r <= s_last_r;
      w_strb_r <= s_strb_r;
      w_data_r <= s_fine[2*WORD_W-1:WORD_W];
    end
  end

  always_comb begin
    f_coarse = f_pair_r;
    for (int b = FINE_BITS; b < WORD_OFS_W; b++) begin
      if (f_ofs_r[b]) begin
        f_coarse = f_coarse << (8 << b);
      end
    end
    s_fine = s_pair_r;
    for (int b = 0; b < FINE_BITS; b++) begin
      if (s_ofs_r[b]) begin
        s_fine = s_fine << (8 << b);
      end
    end
  end

  assign o_axi_wvalid = w_valid_r;
  assign o_axi_wdata  = w_data_r;
  assign o_axi_wstrb  = w_strb_r;
  assign o_axi_wlast  = w_last_r;

  // ==========================================================================
  // Status
  // ==========================================================================
  assign o_idle  = (push_ptr_r == form_ptr_r) && (push_ptr_r == read_ptr_r) &&
                   !f_valid_r && !s_valid_r && !w_valid_r && (resv_r == '0);
  assign o_stall = (o_axi_wvalid && !i_axi_wready) || (o_gb_rd_req.valid && !i_gb_rd_ready);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  a_queue_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid |-> qptr_t'(push_ptr_r - form_ptr_r) < qptr_t'(AXI_MAX_WR));

  a_reader_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    qptr_t'(read_ptr_r - form_ptr_r) <= qptr_t'(push_ptr_r - form_ptr_r));

  a_rsp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gb_rd_rsp.valid |-> line_valid);

  a_line_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_grant |-> line_push_ready);

  a_return_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gb_rd_rsp.valid |-> rb_push_ready);

  a_resv_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resv_r <= RB_CNT_W'(SQ_DEPTH) && rb_count <= resv_r);

  a_aw_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_count_r <= AW_CNT_W'(AXI_MAX_WR));

  a_w_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(o_axi_wdata) &&
      $stable(o_axi_wstrb) && $stable(o_axi_wlast));

  a_rd_addr : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_rd_req.valid |-> o_gb_rd_req.addr == rd_burst.gaddr + gaddr_t'(rd_count_r));

  a_rd_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_rd_req.valid && !i_gb_rd_ready |=> o_gb_rd_req.valid && $stable(o_gb_rd_req));

  a_strobe_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid |-> o_axi_wstrb != '0);
  // verilog_format: on

endmodule
