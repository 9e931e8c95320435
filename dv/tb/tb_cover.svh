// ============================================================================
// tb_cover.svh  Cover points of the test plan
// ============================================================================

  // ==========================================================================
  // Command fields
  // ==========================================================================
  localparam int unsigned CMD_BYTES   = 64;
  localparam int unsigned BEAT_BYTES  = AXI_DATA_W / 8;
  localparam int unsigned REGION_WORDS = 512;

  localparam logic [7:0] OP_DMA       = 8'h02;
  localparam logic [7:0] OP_TMATMUL   = 8'h03;
  localparam logic [7:0] OP_POST      = 8'h04;
  localparam logic [7:0] OP_REDUCE    = 8'h05;
  localparam logic [7:0] OP_TMU       = 8'h06;
  localparam logic [7:0] OP_SYNC      = 8'h07;

  // Events of one decoded command fetch, one bit each
  typedef enum int unsigned {
    EV_DMA_STORE, EV_DMA_UNALIGNED,
    EV_MM_INT4, EV_MM_FI32_OUT, EV_MM_IN0_STAT, EV_MM_CAUSAL, EV_MM_PARTIAL,
    EV_MM_SEGMENTS, EV_MM_FUNCTION, EV_MM_BIAS_SCALE, EV_MM_ROTARY, EV_MM_COMBINE,
    EV_MM_FP8, EV_MM_FP4, EV_MM_FP8_OUT, EV_MM_COMBINE_FP8,
    EV_POST, EV_POST_FI32_IN, EV_POST_FP8_IN, EV_TABLE_LOAD,
    EV_REDUCE_MAX, EV_REDUCE_SUM, EV_REDUCE_SUMSQ, EV_REDUCE_FP8_IN,
    EV_TMU_COPY, EV_TMU_ZERO, EV_TMU_APPEND, EV_TMU_APPEND_FP8,
    EV_WAIT,
    EV_RING_WRAP, EV_TWO_RINGS,
    EV_SB_RAW, EV_SB_WAR, EV_SB_WAW, EV_CORES_PARALLEL,
    EV_COUNT
  } cover_event_e;

  logic [EV_COUNT-1:0] fetch_event = '0;

  // ==========================================================================
  // Read bursts seen at the ports
  // ==========================================================================
  // Beats of one ID return in request order, so each ID keeps the start
  // address and request cycle of its open bursts.
  logic [AXI_ADDR_W-1:0] cov_rd_addr  [AXI_NUM_IDS][$];
  longint unsigned       cov_rd_cycle [AXI_NUM_IDS][$];
  int unsigned           cov_rd_beat  [AXI_NUM_IDS];
  int unsigned           cov_rd_order [$];
  int unsigned           cov_wr_order [$];

  // A command being assembled from its beats, per ID
  logic [8*CMD_BYTES-1:0] cov_cmd [AXI_NUM_IDS];

  // Per ring since the reset: slots fetched, and the DMA regions, cores and
  // fences of the job being fetched
  bit              cov_ring_seen [NUM_RINGS];
  bit              cov_ring_last [NUM_RINGS];
  int unsigned     cov_dma_lo    [NUM_RINGS][$];
  int unsigned     cov_dma_hi    [NUM_RINGS][$];
  bit              cov_dma_store [NUM_RINGS][$];
  bit [1:0]        cov_cores     [NUM_RINGS];

  // Latencies and ordering of the last first beat
  longint unsigned cov_latency   = 0;
  logic            cov_first_beat = 1'b0;
  logic            cov_r_reorder = 1'b0;
  logic            cov_b_reorder = 1'b0;
  logic            cov_r_gap     = 1'b0;
  logic            cov_r_mid     = 1'b0;
  logic            cov_all_ids   = 1'b0;
  logic            cov_r_interleave = 1'b0;

  function automatic int ring_of(input logic [AXI_ADDR_W-1:0] addr);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_used[r] && addr >= ring_base[r] && addr < ring_base[r] + 40'(CMD_BYTES << ring_log2[r])) begin
        return r;
      end
    end
    return -1;
  endfunction

  function automatic void clear_job(input int ring);
    cov_dma_lo[ring].delete();
    cov_dma_hi[ring].delete();
    cov_dma_store[ring].delete();
    cov_cores[ring] = 2'b00;
  endfunction

  // Region range of a DMA command's gbuf words
  function automatic void dma_regions(input logic [8*CMD_BYTES-1:0] cmd, output int unsigned lo,
                                      output int unsigned hi);
    int unsigned first;
    int unsigned last;
    int unsigned words;
    first = int'(cmd[96+:16]);
    words = (int'(cmd[128+:16]) + BLOCK - 1) / BLOCK;
    last  = first + (int'(cmd[176+:16]) - 1) * int'(cmd[272+:16])
            + (int'(cmd[160+:16]) - 1) * int'(cmd[256+:16]) + words - 1;
    lo = first / REGION_WORDS;
    hi = last / REGION_WORDS;
  endfunction

  // Events of one whole command fetched from slot `slot` of ring `ring`
  function automatic logic [EV_COUNT-1:0] decode_fetch(input int ring, input int unsigned slot,
                                                       input logic [8*CMD_BYTES-1:0] cmd);
    logic [EV_COUNT-1:0] ev;
    logic [31:0]         dw0;
    logic [31:0]         dw1;
    int unsigned         lo;
    int unsigned         hi;
    int unsigned         rings;
    bit                  store;
    ev  = '0;
    dw0 = cmd[31:0];
    dw1 = cmd[63:32];

    // Ring wrap and rings in use
    if (slot == 0 && cov_ring_last[ring]) ev[EV_RING_WRAP] = 1'b1;
    if (slot == (1 << ring_log2[ring]) - 1) cov_ring_last[ring] = 1'b1;
    cov_ring_seen[ring] = 1'b1;
    rings = 0;
    for (int r = 0; r < NUM_RINGS; r++) rings += cov_ring_seen[r] ? 1 : 0;
    if (rings >= 2) ev[EV_TWO_RINGS] = 1'b1;

    case (dw0[7:0])
      OP_JOB, OP_FENCE: clear_job(ring);
      OP_SYNC: begin
        if (dw0[8]) ev[EV_WAIT] = 1'b1;
        else clear_job(ring);
      end
      OP_DMA: begin
        store = dw0[8];
        if (store) ev[EV_DMA_STORE] = 1'b1;
        if (cmd[36:32] != 5'd0) ev[EV_DMA_UNALIGNED] = 1'b1;
        dma_regions(cmd, lo, hi);
        for (int i = 0; i < cov_dma_lo[ring].size(); i++) begin
          if (lo <= cov_dma_hi[ring][i] && cov_dma_lo[ring][i] <= hi) begin
            if (!store && cov_dma_store[ring][i]) ev[EV_SB_WAR] = 1'b1;
            if (!store && !cov_dma_store[ring][i]) ev[EV_SB_WAW] = 1'b1;
            if (store && !cov_dma_store[ring][i]) ev[EV_SB_RAW] = 1'b1;
          end
        end
        cov_dma_lo[ring].push_back(lo);
        cov_dma_hi[ring].push_back(hi);
        cov_dma_store[ring].push_back(store);
      end
      OP_TMATMUL: begin
        // Operand formats by (fp, fmt) pair: MXINT4 (0, 1), MXFP8 (1, 0), MXFP4 (1, 1)
        if ((dw0[13] && !dw0[18]) || (dw0[14] && !dw0[19])) ev[EV_MM_INT4] = 1'b1;
        if ((dw0[18] && !dw0[13]) || (dw0[19] && !dw0[14])) ev[EV_MM_FP8] = 1'b1;
        if ((dw0[18] && dw0[13]) || (dw0[19] && dw0[14])) ev[EV_MM_FP4] = 1'b1;
        if (dw0[16:15] == 2'd1) ev[EV_MM_FI32_OUT] = 1'b1;
        if (dw0[16:15] == 2'd3) ev[EV_MM_FP8_OUT] = 1'b1;
        if (dw0[12:11] == 2'd1) ev[EV_MM_CAUSAL] = 1'b1;
        if (dw0[12:11] == 2'd2) ev[EV_MM_PARTIAL] = 1'b1;
        if (dw0[10:9] != 2'd0) ev[EV_MM_SEGMENTS] = 1'b1;
        if (dw1[15:13] != 3'd0) ev[EV_MM_FUNCTION] = 1'b1;
        if (dw1[25:24] != 2'd0 && dw1[28:27] != 2'd0) ev[EV_MM_BIAS_SCALE] = 1'b1;
        if (dw1[30:29] != 2'd0) ev[EV_MM_COMBINE] = 1'b1;
        if (dw1[30:29] != 2'd0 && dw1[31]) ev[EV_MM_COMBINE_FP8] = 1'b1;
        for (int s = 0; s <= int'(dw0[10:9]) && s < 3; s++) begin
          if (cmd[32 * (7 + 2 * s) + 13]) ev[EV_MM_IN0_STAT] = 1'b1;
          if (cmd[32 * (7 + 2 * s) + 14]) ev[EV_MM_ROTARY] = 1'b1;
        end
        cov_cores[ring][dw0[8]] = 1'b1;
      end
      OP_POST: begin
        if (dw0[9]) ev[EV_TABLE_LOAD] = 1'b1;
        else begin
          ev[EV_POST] = 1'b1;
          if (dw0[10]) ev[EV_POST_FI32_IN] = 1'b1;
          if (dw0[15]) ev[EV_POST_FP8_IN] = 1'b1;
          cov_cores[ring][dw0[8]] = 1'b1;
        end
      end
      OP_REDUCE: begin
        if (dw0[10:9] == 2'd0) ev[EV_REDUCE_MAX] = 1'b1;
        if (dw0[10:9] == 2'd1) ev[EV_REDUCE_SUM] = 1'b1;
        if (dw0[10:9] == 2'd2) ev[EV_REDUCE_SUMSQ] = 1'b1;
        if (dw0[15]) ev[EV_REDUCE_FP8_IN] = 1'b1;
        cov_cores[ring][dw0[8]] = 1'b1;
      end
      OP_TMU: begin
        if (dw0[9:8] == 2'd0) ev[EV_TMU_COPY] = 1'b1;
        if (dw0[9:8] == 2'd1) ev[EV_TMU_ZERO] = 1'b1;
        if (dw0[9:8] == 2'd2) ev[EV_TMU_APPEND] = 1'b1;
        if (dw0[9:8] == 2'd2 && (dw0[10] || dw0[11])) ev[EV_TMU_APPEND_FP8] = 1'b1;
      end
      default: ;
    endcase
    if (cov_cores[ring] == 2'b11) ev[EV_CORES_PARALLEL] = 1'b1;
    return ev;
  endfunction

  always @(posedge i_clk) begin
    logic [EV_COUNT-1:0]   ev;
    logic [AXI_ADDR_W-1:0] addr;
    int                    id;
    int                    ring;
    int unsigned           offset;
    int unsigned           slot;
    bit                    first;
    ev             = '0;
    first          = 1'b0;
    cov_r_reorder <= 1'b0;
    cov_b_reorder <= 1'b0;
    cov_r_gap     <= 1'b0;
    cov_r_interleave <= 1'b0;

    if (!i_rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        cov_ring_seen[r] = 1'b0;
        cov_ring_last[r] = 1'b0;
        clear_job(r);
      end
    end
    if (!mem_rst_n) begin
      for (int i = 0; i < AXI_NUM_IDS; i++) begin
        cov_rd_addr[i].delete();
        cov_rd_cycle[i].delete();
        cov_rd_beat[i] = 0;
      end
      cov_rd_order.delete();
      cov_wr_order.delete();
      cov_r_mid = 1'b0;
    end else begin
      // R beat: ordering, latency and the command it carries
      if (i_axi_rvalid && o_axi_rready && cov_rd_addr[i_axi_rid].size() != 0) begin
        id = int'(i_axi_rid);
        for (int i = 0; i < AXI_NUM_IDS; i++) begin
          if (i != id && cov_rd_beat[i] != 0) cov_r_interleave <= 1'b1;
        end
        if (cov_rd_beat[id] == 0) begin
          first = 1'b1;
          cov_latency <= cycle - cov_rd_cycle[id][0];
          if (cov_rd_order[0] != id) cov_r_reorder <= 1'b1;
          foreach (cov_rd_order[i]) begin
            if (cov_rd_order[i] == id) begin
              cov_rd_order.delete(i);
              break;
            end
          end
        end
        addr = (cov_rd_addr[id][0] & ~AXI_ADDR_W'(BEAT_BYTES - 1)) + AXI_ADDR_W'(BEAT_BYTES * cov_rd_beat[id]);
        ring = ring_of(addr);
        if (ring >= 0) begin
          offset = int'(addr - ring_base[ring]) % CMD_BYTES;
          slot   = int'(addr - ring_base[ring]) / CMD_BYTES;
          cov_cmd[id][8 * offset +: 8 * BEAT_BYTES] = i_axi_rdata;
          if (offset + BEAT_BYTES == CMD_BYTES) ev = decode_fetch(ring, slot, cov_cmd[id]);
        end
        if (i_axi_rlast) begin
          void'(cov_rd_addr[id].pop_front());
          void'(cov_rd_cycle[id].pop_front());
          cov_rd_beat[id] = 0;
        end else begin
          cov_rd_beat[id]++;
        end
        cov_r_mid = !i_axi_rlast;
      end else if (cov_r_mid && !i_axi_rvalid) begin
        cov_r_gap <= 1'b1;
      end

      // B: ordering against the oldest open write
      if (i_axi_bvalid && o_axi_bready && cov_wr_order.size() != 0) begin
        if (cov_wr_order[0] != int'(i_axi_bid)) cov_b_reorder <= 1'b1;
        foreach (cov_wr_order[i]) begin
          if (cov_wr_order[i] == int'(i_axi_bid)) begin
            cov_wr_order.delete(i);
            break;
          end
        end
      end

      if (o_axi_arvalid && i_axi_arready) begin
        cov_rd_addr[o_axi_arid].push_back(o_axi_araddr);
        cov_rd_cycle[o_axi_arid].push_back(cycle);
        cov_rd_order.push_back(int'(o_axi_arid));
      end
      if (o_axi_awvalid && i_axi_awready) cov_wr_order.push_back(int'(o_axi_awid));
    end
    fetch_event    <= ev;
    cov_first_beat <= first;
    cov_all_ids    <= 1'b1;
    for (int i = 0; i < AXI_NUM_IDS; i++) if (cov_rd_addr[i].size() == 0) cov_all_ids <= 1'b0;
  end

  // ==========================================================================
  // Register accesses, resets and quiesce seen at the ports
  // ==========================================================================
  logic        apb_done;
  logic        apb_read;
  logic        apb_write;
  logic [11:0] apb_addr;
  logic [31:0] status_seen = '0;
  logic        stop_open   = 1'b0;
  logic        stop_drain  = 1'b0;
  logic        stop_resume = 1'b0;
  logic        idle_ack_q  = 1'b0;
  logic        cause_read;
  logic        jobs_read;
  logic        tail_setup;

  assign apb_done  = i_apb_psel && i_apb_penable && o_apb_pready;
  assign apb_read  = apb_done && !i_apb_pwrite && !o_apb_pslverr;
  assign apb_write = apb_done && i_apb_pwrite && !o_apb_pslverr;
  assign apb_addr  = i_apb_paddr;

  assign cause_read = apb_read && apb_addr >= REG_ERR_CAUSE &&
                      apb_addr < REG_ERR_CAUSE + 12'(16 * ERR_ENTRIES) && apb_addr[3:0] == 4'h0;
  assign jobs_read  = apb_read && apb_addr >= REG_RING && apb_addr < REG_RING + 12'(32 * NUM_RINGS) &&
                      apb_addr[4:0] == RING_JOBS[4:0];
  assign tail_setup = i_apb_psel && !i_apb_penable && i_apb_pwrite && i_apb_paddr >= REG_RING &&
                      i_apb_paddr < REG_RING + 12'(32 * NUM_RINGS) && i_apb_paddr[4:0] == RING_TAIL[4:0];

  always @(posedge i_clk) begin
    if (apb_read && apb_addr == REG_STATUS) status_seen <= o_apb_prdata;
    idle_ack_q <= o_idle_ack;

    // A stop that finds bursts open, its drain to the idle acknowledge, and
    // the first burst after the stop is released
    if (!i_rst_n || !mem_rst_n) begin
      stop_open   <= 1'b0;
      stop_drain  <= 1'b0;
      stop_resume <= 1'b0;
    end else begin
      if (i_stop_req && !stop_q && (rd_open != 0 || wr_open != 0)) stop_open <= 1'b1;
      if (!i_stop_req) stop_open <= 1'b0;
      stop_drain <= stop_open && o_idle_ack && !idle_ack_q;
      if (!i_stop_req && stop_q && doorbell_cycle != 0 && !flow_done) stop_resume <= 1'b1;
      if (stop_resume && ((o_axi_arvalid && i_axi_arready) || (o_axi_awvalid && i_axi_awready))) begin
        stop_resume <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Commands fetched and decoded
  c_dma_store:        cover property (@(posedge i_clk) fetch_event[EV_DMA_STORE]);
  c_dma_unaligned:    cover property (@(posedge i_clk) fetch_event[EV_DMA_UNALIGNED]);
  c_mm_int4:          cover property (@(posedge i_clk) fetch_event[EV_MM_INT4]);
  c_mm_fi32_out:      cover property (@(posedge i_clk) fetch_event[EV_MM_FI32_OUT]);
  c_mm_in0_stat:      cover property (@(posedge i_clk) fetch_event[EV_MM_IN0_STAT]);
  c_mm_causal:        cover property (@(posedge i_clk) fetch_event[EV_MM_CAUSAL]);
  c_mm_partial:       cover property (@(posedge i_clk) fetch_event[EV_MM_PARTIAL]);
  c_mm_segments:      cover property (@(posedge i_clk) fetch_event[EV_MM_SEGMENTS]);
  c_mm_function:      cover property (@(posedge i_clk) fetch_event[EV_MM_FUNCTION]);
  c_mm_bias_scale:    cover property (@(posedge i_clk) fetch_event[EV_MM_BIAS_SCALE]);
  c_mm_rotary:        cover property (@(posedge i_clk) fetch_event[EV_MM_ROTARY]);
  c_mm_combine:       cover property (@(posedge i_clk) fetch_event[EV_MM_COMBINE]);
  c_mm_fp8:           cover property (@(posedge i_clk) fetch_event[EV_MM_FP8]);
  c_mm_fp4:           cover property (@(posedge i_clk) fetch_event[EV_MM_FP4]);
  c_mm_fp8_out:       cover property (@(posedge i_clk) fetch_event[EV_MM_FP8_OUT]);
  c_mm_combine_fp8:   cover property (@(posedge i_clk) fetch_event[EV_MM_COMBINE_FP8]);
  c_post:             cover property (@(posedge i_clk) fetch_event[EV_POST]);
  c_post_fi32_in:     cover property (@(posedge i_clk) fetch_event[EV_POST_FI32_IN]);
  c_post_fp8_in:      cover property (@(posedge i_clk) fetch_event[EV_POST_FP8_IN]);
  c_table_load:       cover property (@(posedge i_clk) fetch_event[EV_TABLE_LOAD]);
  c_reduce_max:       cover property (@(posedge i_clk) fetch_event[EV_REDUCE_MAX]);
  c_reduce_sum:       cover property (@(posedge i_clk) fetch_event[EV_REDUCE_SUM]);
  c_reduce_sumsq:     cover property (@(posedge i_clk) fetch_event[EV_REDUCE_SUMSQ]);
  c_reduce_fp8_in:    cover property (@(posedge i_clk) fetch_event[EV_REDUCE_FP8_IN]);
  c_tmu_copy:         cover property (@(posedge i_clk) fetch_event[EV_TMU_COPY]);
  c_tmu_zero:         cover property (@(posedge i_clk) fetch_event[EV_TMU_ZERO]);
  c_tmu_append:       cover property (@(posedge i_clk) fetch_event[EV_TMU_APPEND]);
  c_tmu_append_fp8:   cover property (@(posedge i_clk) fetch_event[EV_TMU_APPEND_FP8]);
  c_sync_wait:        cover property (@(posedge i_clk) fetch_event[EV_WAIT]);

  // Rings, jobs and ordering between commands
  c_ring_wrap:        cover property (@(posedge i_clk) fetch_event[EV_RING_WRAP]);
  c_two_rings:        cover property (@(posedge i_clk) fetch_event[EV_TWO_RINGS]);
  c_job_chain:        cover property (@(posedge i_clk) jobs_read && o_apb_prdata >= 32'd2);
  c_sb_raw:           cover property (@(posedge i_clk) fetch_event[EV_SB_RAW]);
  c_sb_war:           cover property (@(posedge i_clk) fetch_event[EV_SB_WAR]);
  c_sb_waw:           cover property (@(posedge i_clk) fetch_event[EV_SB_WAW]);
  c_cores_parallel:   cover property (@(posedge i_clk) fetch_event[EV_CORES_PARALLEL]);

  // Interrupts and errors read back
  c_irq_error:        cover property (@(posedge i_clk) apb_read && apb_addr == REG_IRQ_STATUS && o_apb_prdata[0]);
  c_irq_fence:        cover property (@(posedge i_clk) apb_read && apb_addr == REG_IRQ_STATUS && o_apb_prdata[1]);
  c_irq_job:          cover property (@(posedge i_clk) apb_read && apb_addr == REG_IRQ_STATUS &&
                                      o_apb_prdata[2 +: NUM_RINGS] != '0);
  c_err_axi_data:     cover property (@(posedge i_clk) cause_read && o_apb_prdata[3:0] == 4'd1);
  c_err_fetch:        cover property (@(posedge i_clk) cause_read && o_apb_prdata[3:0] == 4'd2);
  c_err_malformed:    cover property (@(posedge i_clk) cause_read && o_apb_prdata[3:0] == 4'd3);
  c_err_framing:      cover property (@(posedge i_clk) cause_read && o_apb_prdata[3:0] == 4'd5);
  c_err_host_abort:   cover property (@(posedge i_clk) cause_read && o_apb_prdata[3:0] == 4'd6);
  c_err_sync_overflow: cover property (@(posedge i_clk) cause_read && o_apb_prdata[3:0] == 4'd7);
  c_err_log_overflow: cover property (@(posedge i_clk) apb_read && apb_addr == REG_ERR_STATUS && o_apb_prdata[8]);
  c_err_bresp:        cover property (@(posedge i_clk) i_axi_bvalid && o_axi_bready && i_axi_bresp[1]);
  c_abort_traffic:    cover property (@(posedge i_clk) apb_write && apb_addr == REG_CONTROL && i_apb_pwdata[0] &&
                                      (rd_open != 0 || wr_open != 0));
  c_abort_idle:       cover property (@(posedge i_clk) apb_write && apb_addr == REG_CONTROL && i_apb_pwdata[0] &&
                                      !status_seen[2] && rd_open == 0 && wr_open == 0);
  c_apb_slverr:       cover property (@(posedge i_clk) apb_done && o_apb_pslverr);

  // Resets under traffic and the first cycle after them
  c_reset_with_bus:   cover property (@(posedge i_clk) !i_rst_n && rst_q && !mem_rst_n &&
                                      (rd_open != 0 || wr_open != 0));
  c_reset_npu_alone:  cover property (@(posedge i_clk) !i_rst_n && rst_q && mem_rst_n &&
                                      doorbell_cycle != 0 && !flow_done);
  c_reset_peer:       cover property (@(posedge i_clk) !peer_rst_n && i_rst_n && rst_q && o_sync_out_req);
  c_reset_first_access: cover property (@(posedge i_clk) i_rst_n && !rst_q && i_apb_psel && !i_apb_penable);
  c_reset_first_doorbell: cover property (@(posedge i_clk) i_rst_n && !rst_q && tail_setup);
  c_reset_sync_held:  cover property (@(posedge i_clk) i_rst_n && !rst_q && i_sync_in_req);

  // Quiesce
  c_stop_open:        cover property (@(posedge i_clk) stop_open);
  c_stop_drain:       cover property (@(posedge i_clk) stop_drain);
  c_stop_resume:      cover property (@(posedge i_clk) stop_resume &&
                                      ((o_axi_arvalid && i_axi_arready) || (o_axi_awvalid && i_axi_awready)));

  // AXI backpressure, latency and ordering
  c_ar_stall:         cover property (@(posedge i_clk) o_axi_arvalid && !i_axi_arready);
  c_aw_stall:         cover property (@(posedge i_clk) o_axi_awvalid && !i_axi_awready);
  c_w_stall:          cover property (@(posedge i_clk) o_axi_wvalid && !i_axi_wready);
  c_r_gap:            cover property (@(posedge i_clk) cov_r_gap);
  c_rd_latency_short: cover property (@(posedge i_clk) cov_first_beat && cov_latency <= 4);
  c_rd_latency_long:  cover property (@(posedge i_clk) cov_first_beat && cov_latency >= 200);
  c_r_reorder:        cover property (@(posedge i_clk) cov_r_reorder);
  c_b_reorder:        cover property (@(posedge i_clk) cov_b_reorder);
  c_rd_all_ids:       cover property (@(posedge i_clk) cov_all_ids);
  c_r_interleave:     cover property (@(posedge i_clk) cov_r_interleave);

  // Sync ports
  c_sync_out:         cover property (@(posedge i_clk) o_sync_out_req && i_sync_out_ack);
  c_sync_out_held:    cover property (@(posedge i_clk) o_sync_out_req && !i_sync_out_ack && peer_rst_n);
  c_sync_in:          cover property (@(posedge i_clk) i_sync_in_req && o_sync_in_ack);
