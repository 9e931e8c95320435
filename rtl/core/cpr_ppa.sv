// ============================================================================
// cpr_ppa.sv  Post-processing array of one matrix core
// ============================================================================
module cpr_ppa
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_ppa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Commands taken by the core, in issue order
  input  logic     i_cmd_valid,
  input  ppa_cmd_t i_cmd,
  output logic     o_cmd_ready,
  input  logic     i_abort,

  // Accumulator drain
  input  acc_drain_t i_drain,
  output logic       o_drain_ready,

  // gbuf write port
  output gb_wr_req_t o_wr_req,
  input  logic       i_wr_ready,
  input  logic       i_wr_done,

  // gbuf read port
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp,

  // Tag events
  output tag_event_t o_release,
  output tag_event_t o_complete,

  output logic o_busy
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned FI32_BEAT_WORDS = DRAIN_LANES / FI32_PER_WORD;
  localparam int unsigned PUSH = (FI32_BEAT_WORDS > 2) ? FI32_BEAT_WORDS : 2;
  // The write queue holds every word that the beats in the lanes can
  // still produce, so that the lanes never stall: about one word a cycle
  // over the 30-cycle loop from acceptance to the queue.
  localparam int unsigned WRQ_DEPTH = 32;
  localparam int unsigned EVQ_DEPTH = 4;
  localparam int unsigned CNT_W = 8;
  localparam int unsigned PUSH_W = $clog2(PUSH + 1);
  localparam int unsigned WRQ_CNT_W = $clog2(WRQ_DEPTH + 1);
  localparam int unsigned EVQ_CNT_W = $clog2(EVQ_DEPTH + 1);
  localparam int unsigned EVENT_W = TAG_W + CNT_W;
  localparam int unsigned FLOW_W = $clog2(LANE_LAT + 2);
  localparam int unsigned CFG_CNT_W = $clog2(CFG_DEPTH + 1);

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [PUSH_W-1:0] push_cnt_t;
  typedef logic [WRQ_CNT_W:0] credit_t;
  typedef logic [EVQ_CNT_W:0] ev_credit_t;
  typedef logic [DRAIN_BEAT_W-1:0] beat_idx_t;
  typedef logic [FLOW_W-1:0] flow_t;

  typedef struct packed {
    tag_t tag;
    cnt_t target;
  } event_t;

  // ==========================================================================
  // Command queue
  // ==========================================================================
  logic                 cmd_valid;
  ppa_cmd_t             cmd_head;
  logic                 cmd_pop;
  logic [CFG_CNT_W-1:0] cmd_count;

  cpr_fifo #(
    .WIDTH($bits(ppa_cmd_t)),
    .DEPTH(CFG_DEPTH)
  ) u_cmds (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(i_cmd_valid),
    .o_push_ready(o_cmd_ready),
    .i_push_data (i_cmd),
    .o_pop_valid (cmd_valid),
    .i_pop_ready (cmd_pop),
    .o_pop_data  (cmd_head),
    .o_count     (cmd_count)
  );

  // ==========================================================================
  // Tile walker and operand reads
  // ==========================================================================
  localparam int unsigned IN_POP_W = $clog2(IN_BEAT_WORDS + 1);
  localparam int unsigned IN_CNT_W = $clog2(IN_FIFO_DEPTH + 1);
  localparam int unsigned AUX_CNT_W = $clog2(AUX_FIFO_DEPTH + 1);

  logic                     rec_valid;
  tile_rec_t                rec;
  word_t                    rec_words [HDR_READS];
  logic                     rec_pop;
  logic                     close;
  cmd_id_t                  close_id;
  stream_t                  in_head   [IN_BEAT_WORDS];
  logic     [ IN_CNT_W-1:0] in_count;
  logic     [ IN_POP_W-1:0] in_pop;
  stream_t                  aux_head  [2];
  logic     [AUX_CNT_W-1:0] aux_count;
  logic     [          1:0] aux_pop;
  logic                     fetch_busy;

  cpr_ppa_fetch u_fetch (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_abort    (i_abort),
    .i_cmd_valid(cmd_valid),
    .i_cmd      (cmd_head),
    .o_cmd_pop  (cmd_pop),
    .o_rec_valid(rec_valid),
    .o_rec      (rec),
    .o_rec_words(rec_words),
    .i_rec_pop  (rec_pop),
    .i_close    (close),
    .i_close_id (close_id),
    .o_in_head  (in_head),
    .o_in_count (in_count),
    .i_in_pop   (in_pop),
    .o_aux_head (aux_head),
    .o_aux_count(aux_count),
    .i_aux_pop  (aux_pop),
    .o_rd_req   (o_rd_req),
    .i_rd_ready (i_rd_ready),
    .i_rd_rsp   (i_rd_rsp),
    .o_busy     (fetch_busy)
  );

  // ==========================================================================
  // Beat acceptance
  // ==========================================================================
  // Writes and events that a beat will cause are reserved when it is taken,
  // so that the pipeline behind never stalls. A beat of another output
  // format waits until the pipeline is empty, which keeps the write and
  // event sources one at a time.
  credit_t    reserved_r;
  ev_credit_t ev_reserved_r;
  out_fmt_e   mode_r;
  flow_t      flow_r;
  logic       requant_busy;
  logic       wr_pop;
  logic       event_fire;
  push_cnt_t  need_writes;
  logic       need_event;
  logic       room;
  logic       accept;
  beat_ctl_t  next;
  acc_drain_t out_beat;

  always_comb begin
    need_writes = '0;
    case (next.desc.fmt)
      OUT_MXINT8: begin
        need_writes = push_cnt_t'(next.beat == beat_idx_t'(DRAIN_BEATS - 1)) +
                      push_cnt_t'(next.last);
      end
      OUT_FI32: begin
        need_writes = push_cnt_t'(FI32_BEAT_WORDS);
      end
      default: begin
      end
    endcase
    need_event = next.last && next.desc.last_tile;
  end

  // Room for each possible need is compared against constants, so that the
  // late beat fields only select among the results
  logic [2**PUSH_W-1:0] wr_room;
  logic [          1:0] ev_room;

  always_comb begin
    for (int n = 0; n < 2 ** PUSH_W; n++) begin
      wr_room[n] = (n <= WRQ_DEPTH) && (reserved_r <= credit_t'(WRQ_DEPTH - n));
    end
    for (int n = 0; n < 2; n++) begin
      ev_room[n] = (ev_reserved_r <= ev_credit_t'(EVQ_DEPTH - n));
    end
  end

  assign room   = wr_room[need_writes] && ev_room[need_event] &&
                  ((next.desc.fmt == mode_r) || (flow_r == '0 && !requant_busy));
  assign accept = next.valid && room;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  beat_ctl_t                    in_beat;
  fi32_t      [DRAIN_LANES-1:0] in_value;
  fi32_t      [DRAIN_LANES-1:0] in_bias;
  logic                         in_negate;
  fi32_t      [DRAIN_LANES-1:0] in_scale;
  comb_mode_e                   in_comb_mode;
  elem_t      [DRAIN_LANES-1:0] in_comb_elem;
  bexp_t      [            1:0] in_comb_exp;
  logic                         in_busy;

  cpr_ppa_in u_in (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_drain      (i_drain),
    .o_drain_ready(o_drain_ready),
    .i_rec_valid  (rec_valid),
    .i_rec        (rec),
    .i_rec_words  (rec_words),
    .o_rec_pop    (rec_pop),
    .o_close      (close),
    .o_close_id   (close_id),
    .i_in_head    (in_head),
    .i_in_count   (in_count),
    .o_in_pop     (in_pop),
    .i_aux_head   (aux_head),
    .i_aux_count  (aux_count),
    .o_aux_pop    (aux_pop),
    .o_next       (next),
    .i_room       (room),
    .o_beat       (in_beat),
    .o_value      (in_value),
    .o_bias       (in_bias),
    .o_negate     (in_negate),
    .o_scale      (in_scale),
    .o_comb_mode  (in_comb_mode),
    .o_comb_elem  (in_comb_elem),
    .o_comb_exp   (in_comb_exp),
    .o_busy       (in_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r    <= '0;
      ev_reserved_r <= '0;
      mode_r        <= OUT_NONE;
      flow_r        <= '0;
    end else begin
      reserved_r <= reserved_r + (accept ? credit_t'(need_writes) : '0) - credit_t'(wr_pop);
      ev_reserved_r <= ev_reserved_r + ev_credit_t'(accept && need_event) -
                       ev_credit_t'(event_fire);
      flow_r <= flow_r + flow_t'(accept) - flow_t'(out_beat.valid);
      if (accept) begin
        mode_r <= next.desc.fmt;
      end
    end
  end

  // ==========================================================================
  // Lanes: bias, rescale, rotary and combine
  // ==========================================================================
  // Every lane has one 24 x 24 multiplier for rescale and one 24 x 9
  // multiplier that rotary and combine share, since a command never enables
  // both. Rescale and combine multiply may run together at full rate.
  beat_ctl_t                    ctl_r       [LANE_LAT];
  comb_mode_e                   comb_mode_r [COMB_AT];
  elem_t      [DRAIN_LANES-1:0] comb_elem_r [COMB_AT];
  bexp_t      [            1:0] comb_exp_r  [COMB_AT];
  logic       [    COMB_AT:0]   rot_valid_r;
  fi32_t      [DRAIN_LANES-1:0] scaled;
  fi32_t      [DRAIN_LANES-1:0] result;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < LANE_LAT; s++) begin
        ctl_r[s].valid <= 1'b0;
      end
      rot_valid_r <= '0;
    end else begin
      ctl_r[0].valid <= in_beat.valid;
      for (int s = 1; s < LANE_LAT; s++) begin
        ctl_r[s].valid <= ctl_r[s-1].valid;
      end
      rot_valid_r <= {rot_valid_r[COMB_AT-1:0],
                      in_beat.valid && in_comb_mode == COMB_MODE_ROT};
    end
  end

  always_ff @(posedge i_clk) begin
    {ctl_r[0].row, ctl_r[0].beat, ctl_r[0].last, ctl_r[0].desc} <=
        {in_beat.row, in_beat.beat, in_beat.last, in_beat.desc};
    for (int s = 1; s < LANE_LAT; s++) begin
      {ctl_r[s].row, ctl_r[s].beat, ctl_r[s].last, ctl_r[s].desc} <=
          {ctl_r[s-1].row, ctl_r[s-1].beat, ctl_r[s-1].last, ctl_r[s-1].desc};
    end
    comb_mode_r[0] <= in_comb_mode;
    comb_elem_r[0] <= in_comb_elem;
    comb_exp_r[0]  <= in_comb_exp;
    for (int s = 1; s < COMB_AT; s++) begin
      comb_mode_r[s] <= comb_mode_r[s-1];
      comb_elem_r[s] <= comb_elem_r[s-1];
      comb_exp_r[s]  <= comb_exp_r[s-1];
    end
  end

  for (genvar l = 0; l < DRAIN_LANES; l++) begin : g_lane
    localparam int unsigned PAIR = l ^ 1;
    localparam int unsigned EVEN_L = l - (l % 2);
    mx_value_t comb_t;
    mx_value_t comb_s;

    // Combine takes the lane's own element. Rotary takes the pair's cos
    // (even lane) and sin (odd lane) elements with their exponents.
    always_comb begin
      if (comb_mode_r[COMB_AT-1] == COMB_MODE_ROT) begin
        comb_t = '{elem: comb_elem_r[COMB_AT-1][EVEN_L], exp: comb_exp_r[COMB_AT-1][0]};
        comb_s = '{elem: comb_elem_r[COMB_AT-1][EVEN_L+1], exp: comb_exp_r[COMB_AT-1][1]};
      end else begin
        comb_t = '{elem: comb_elem_r[COMB_AT-1][l], exp: comb_exp_r[COMB_AT-1][0]};
        comb_s = comb_t;
      end
    end

    cpr_ppa_lane #(
      .EVEN(l % 2 == 0)
    ) u_lane (
      .i_clk        (i_clk),
      .i_value      (in_value[l]),
      .i_bias       (in_bias[l]),
      .i_negate     (in_negate),
      .i_scale      (in_scale[l]),
      .i_comb_mode  (comb_mode_r[COMB_AT-1]),
      .i_comb_second(rot_valid_r[COMB_AT]),
      .i_comb_t     (comb_t),
      .i_comb_s     (comb_s),
      .i_pair       (scaled[PAIR]),
      .o_scaled     (scaled[l]),
      .o_result     (result[l])
    );
  end

  // ==========================================================================
  // Output beat
  // ==========================================================================
  // Lanes at and above the tile's lanes leave as zero

  always_comb begin
    out_beat       = '0;
    out_beat.valid = ctl_r[LANE_LAT-1].valid;
    out_beat.row   = ctl_r[LANE_LAT-1].row;
    out_beat.beat  = ctl_r[LANE_LAT-1].beat;
    out_beat.last  = ctl_r[LANE_LAT-1].last;
    out_beat.desc  = ctl_r[LANE_LAT-1].desc;
    for (int l = 0; l < DRAIN_LANES; l++) begin
      if ((BLOCK_W + 1)'(ctl_r[LANE_LAT-1].beat) * (BLOCK_W + 1)'(DRAIN_LANES) +
          (BLOCK_W + 1)'(l) < ctl_r[LANE_LAT-1].desc.lanes) begin
        out_beat.value[l] = result[l];
      end
    end
  end

  // ==========================================================================
  // Output: MXINT8 requantization
  // ==========================================================================
  logic   row_valid;
  gaddr_t row_addr;
  word_t  row_word;
  logic   exp_valid;
  gaddr_t exp_addr;
  word_t  exp_word;
  logic   requant_end;
  tag_t   requant_tag;
  logic   requant_last_tile;

  cpr_ppa_requant u_requant (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (out_beat.valid && out_beat.desc.fmt == OUT_MXINT8),
    .i_beat     (out_beat),
    .o_row_valid(row_valid),
    .o_row_addr (row_addr),
    .o_row_word (row_word),
    .o_exp_valid(exp_valid),
    .o_exp_addr (exp_addr),
    .o_exp_word (exp_word),
    .o_tile_end (requant_end),
    .o_tag      (requant_tag),
    .o_last_tile(requant_last_tile),
    .o_busy     (requant_busy)
  );

  // ==========================================================================
  // Output: FI32 words
  // ==========================================================================
  logic                         fi32_valid;
  gaddr_t                       fi32_base;
  gaddr_t [FI32_BEAT_WORDS-1:0] fi32_addr;
  word_t  [FI32_BEAT_WORDS-1:0] fi32_word;

  assign fi32_valid = out_beat.valid && out_beat.desc.fmt == OUT_FI32;
  assign fi32_base  = out_beat.desc.out_addr +
                      gaddr_t'(out_beat.row) * gaddr_t'(FI32_ROW_WORDS) +
                      gaddr_t'(out_beat.beat) * gaddr_t'(FI32_BEAT_WORDS);

  for (genvar k = 0; k < FI32_BEAT_WORDS; k++) begin : g_fi32_word
    assign fi32_addr[k] = fi32_base + gaddr_t'(k);
    assign fi32_word[k] = out_beat.value[k*FI32_PER_WORD+:FI32_PER_WORD];
  end

  // ==========================================================================
  // Write queue
  // ==========================================================================
  push_cnt_t                 push_count;
  gaddr_t    [     PUSH-1:0] push_addr;
  word_t     [     PUSH-1:0] push_data;
  logic      [WRQ_CNT_W-1:0] wrq_count;

  always_comb begin
    push_count = '0;
    push_addr  = '0;
    push_data  = '0;
    if (row_valid) begin
      push_count   = push_cnt_t'(1) + push_cnt_t'(exp_valid);
      push_addr[0] = row_addr;
      push_data[0] = row_word;
      push_addr[1] = exp_addr;
      push_data[1] = exp_word;
    end else if (fi32_valid) begin
      push_count = push_cnt_t'(FI32_BEAT_WORDS);
      for (int k = 0; k < FI32_BEAT_WORDS; k++) begin
        push_addr[k] = fi32_addr[k];
        push_data[k] = fi32_word[k];
      end
    end
  end

  cpr_ppa_wrq #(
    .DEPTH(WRQ_DEPTH),
    .PUSH (PUSH)
  ) u_wrq (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_count(push_count),
    .i_push_addr (push_addr),
    .i_push_data (push_data),
    .o_req       (o_wr_req),
    .i_ready     (i_wr_ready),
    .o_count     (wrq_count)
  );

  assign wr_pop = o_wr_req.valid && i_wr_ready;

  // ==========================================================================
  // Write completion tracking
  // ==========================================================================
  cnt_t pushed_r;
  cnt_t done_r;
  cnt_t outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r      <= '0;
      done_r        <= '0;
      outstanding_r <= '0;
    end else begin
      pushed_r      <= pushed_r + cnt_t'(push_count);
      done_r        <= done_r + cnt_t'(i_wr_done);
      outstanding_r <= outstanding_r + cnt_t'(wr_pop) - cnt_t'(i_wr_done);
    end
  end

  // ==========================================================================
  // Tag events
  // ==========================================================================
  // An event waits in order until every write pushed before it is done.
  // Tiles without writes only wait for the writes of earlier tiles.
  logic                       event_push;
  event_t                     event_in;
  logic                       event_valid;
  event_t                     event_head;
  logic                       beat_end;
  logic       [EVQ_CNT_W-1:0] evq_count;
  logic                       evq_ready;
  tag_event_t                 event_r;

  assign beat_end = out_beat.valid && out_beat.last && out_beat.desc.last_tile &&
                    (out_beat.desc.fmt != OUT_MXINT8);

  always_comb begin
    event_push = 1'b0;
    event_in   = '{tag: out_beat.desc.tag, target: pushed_r + cnt_t'(push_count)};
    if (requant_end && requant_last_tile) begin
      event_push   = 1'b1;
      event_in.tag = requant_tag;
    end else if (beat_end) begin
      event_push = 1'b1;
    end
  end

  cpr_fifo #(
    .WIDTH(EVENT_W),
    .DEPTH(EVQ_DEPTH)
  ) u_evq (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(event_push),
    .o_push_ready(evq_ready),
    .i_push_data (event_in),
    .o_pop_valid (event_valid),
    .i_pop_ready (event_fire),
    .o_pop_data  (event_head),
    .o_count     (evq_count)
  );

  logic [CNT_W-1:0] event_wait;

  assign event_wait = event_head.target - done_r;
  assign event_fire = event_valid && (event_wait == '0 || event_wait[CNT_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
    end else begin
      event_r <= '{valid: event_fire, tag: event_head.tag};
    end
  end

  assign o_release = event_r;
  assign o_complete = event_r;

  // ==========================================================================
  // Activity
  // ==========================================================================
  assign o_busy = (cmd_count != '0) || fetch_busy || in_busy || (flow_r != '0) ||
                  requant_busy || wrq_count != '0 || outstanding_r != '0 ||
                  ev_reserved_r != '0 || event_r.valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Shadow state of the checks below, not part of the design
  row_idx_t         expect_row_r;
  beat_idx_t        expect_beat_r;
  logic      [31:0] last_tiles_r;
  logic      [31:0] events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_row_r  <= '0;
      expect_beat_r <= '0;
      last_tiles_r  <= '0;
      events_r      <= '0;
    end else begin
      if (accept) begin
        if (next.last) begin
          expect_row_r  <= '0;
          expect_beat_r <= '0;
        end else if (next.beat == beat_idx_t'(DRAIN_BEATS - 1)) begin
          expect_row_r  <= expect_row_r + row_idx_t'(1);
          expect_beat_r <= '0;
        end else begin
          expect_beat_r <= expect_beat_r + beat_idx_t'(1);
        end
      end
      last_tiles_r <= last_tiles_r + 32'(accept && need_event);
      events_r     <= events_r + 32'(event_fire);
    end
  end

  a_drain_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> next.row == expect_row_r && next.beat == expect_beat_r);

  a_drain_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && next.last |->
      row_cnt_t'(next.row) + row_cnt_t'(1) == next.desc.rows &&
      next.beat == beat_idx_t'(DRAIN_BEATS - 1));

  a_event_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) events_r <= last_tiles_r);

  a_one_event_per_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> events_r == last_tiles_r);
`endif

  // Handshakes, sources and bounds
  a_drain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drain.valid && !o_drain_ready |=> i_drain.valid && $stable(
      i_drain
  ));

  a_drain_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_drain.valid
  ) && !$isunknown(
      i_wr_ready
  ) && !$isunknown(
      i_wr_done
  ));

  a_fmt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drain.valid |-> i_drain.desc.fmt inside {OUT_MXINT8, OUT_FI32, OUT_NONE});

  a_one_push_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row_valid && fi32_valid));

  a_one_event_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(requant_end && requant_last_tile && beat_end));

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserved_r <= credit_t'(WRQ_DEPTH) && credit_t'(wrq_count) <= reserved_r);

  a_event_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_reserved_r <= ev_credit_t'(EVQ_DEPTH) && ev_credit_t'(evq_count) <= ev_reserved_r);

  // Event targets are compared modulo 2^CNT_W
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cnt_t'(pushed_r - done_r) < cnt_t'(2 ** (CNT_W - 2)));

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done |-> outstanding_r != '0);

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_push |-> evq_ready);

  a_release_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release.valid == o_complete.valid);

  a_event_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release.valid |-> o_release.tag == o_complete.tag && !$isunknown(
      o_release.tag
  ));

  a_rotary_second_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rot_valid_r[COMB_AT] |-> !ctl_r[COMB_AT-1].valid);

  a_flow_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flow_r <= flow_t'(LANE_LAT + 1));

endmodule
