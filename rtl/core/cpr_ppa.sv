// ============================================================================
// cpr_ppa.sv  Post-processing array of one matrix core
// ============================================================================
module cpr_ppa
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_lut_pkg::*;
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

  // Lookup port of the table engine
  output logic  [LUT_GROUPS-1:0] o_lut_req_valid,
  input  logic  [LUT_GROUPS-1:0] i_lut_req_ready,
  output func_e                  o_lut_req_func,
  output fi32_t [LUT_LANES-1:0]  o_lut_req_value,
  input  logic  [LUT_GROUPS-1:0] i_lut_rsp_valid,
  input  fi32_t [LUT_LANES-1:0]  i_lut_rsp_value,

  // Share of the engine: this PPA holds it alone, or must wait for its
  // turn or the other PPA's lookups; want, full and post go to the share
  input  logic i_lut_alone,
  input  logic i_lut_block,
  output logic o_lut_want,
  output logic o_lut_full,
  output logic o_lut_post,

  // Table load (core 0)
  output logic  o_load_valid,
  output logic  o_load_first,
  output func_e o_load_func,
  output word_t o_load_data,

  // Tag events
  output tag_event_t o_release,
  output tag_event_t o_complete,

  output logic o_busy,
  output logic o_lut_busy,
  output logic o_lut_stall
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned FI32_BEAT_WORDS = DRAIN_LANES / FI32_PER_WORD;
  localparam int unsigned PUSH = (FI32_BEAT_WORDS > 2) ? FI32_BEAT_WORDS : 2;
  localparam int unsigned EVQ_DEPTH = 4;
  localparam int unsigned CNT_W = 9;
  localparam int unsigned PUSH_W = $clog2(PUSH + 1);
  localparam int unsigned EVQ_CNT_W = $clog2(EVQ_DEPTH + 1);
  localparam int unsigned EVENT_W = TAG_W + CNT_W;
  // A beat with a function takes FUNC_LAT cycles more, and FUNC_HOLD more
  // ahead of combine. FUNC_SPAN covers a beat from acceptance until its
  // last lookup is taken.
  localparam int unsigned FUNC_LAT = LUT_LAT + LUT_GROUPS - 1;
  localparam int unsigned CTL_LAT = LANE_LAT + FUNC_LAT + FUNC_HOLD;
  // A write credit taken at acceptance returns CTL_LAT + 5 cycles later:
  // the input register, the lanes and function stage, the push, the bank
  // read, the output register and the pop. The queue must hold that loop at
  // one word a cycle. It holds 64 words, the 32 macro rows of each bank in
  // the full build, because FI32 output at K = 4 writes a tile's 128 words
  // while the next tile computes, and the drain can only run ahead of the
  // port by what the queue holds. At the 40 words of the loop the array
  // waits for the drain (core_preload_fi32_k4).
  localparam int unsigned WRQ_LOOP = CTL_LAT + 5;
  localparam int unsigned WRQ_DEPTH = 64;
  localparam int unsigned WRQ_CNT_W = $clog2(WRQ_DEPTH + 1);
  localparam int unsigned FUNC_SPAN = LANE_LAT + LUT_GROUPS + 1;
  localparam int unsigned SPAN_W = $clog2(FUNC_SPAN + 1);
  localparam int unsigned FLOW_W = $clog2(CTL_LAT + 2);
  localparam int unsigned CFG_CNT_W = $clog2(CFG_DEPTH + 1);

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [PUSH_W-1:0] push_cnt_t;
  typedef logic [WRQ_CNT_W:0] credit_t;
  typedef logic [EVQ_CNT_W:0] ev_credit_t;
  typedef logic [DRAIN_BEAT_W-1:0] beat_idx_t;
  typedef logic [FLOW_W-1:0] flow_t;
  typedef logic [SPAN_W-1:0] span_t;

  typedef struct packed {
    tag_t tag;
    cnt_t target;
  } event_t;

  if (WRQ_DEPTH < WRQ_LOOP || WRQ_DEPTH % PUSH != 0) begin : g_wrq_check
    $error("the write queue must hold its credit loop in whole pushes");
  end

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
  word_t                    rec_words [REC_WORDS];
  logic                     rec_pop;
  logic                     close;
  cmd_id_t                  close_id;
  stream_t                  in_head   [IN_BEAT_WORDS];
  logic     [ IN_CNT_W-1:0] in_count;
  logic     [ IN_POP_W-1:0] in_pop;
  stream_t                  aux_head  [AUX_TABLES];
  logic     [AUX_CNT_W-1:0] aux_count;
  logic     [AUX_POP_W-1:0] aux_pop;
  logic                     fetch_busy;

  // A table load at the head of the queue goes to the load unit instead,
  // which owns the read port while it runs
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_post_t  head_post;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       head_load;
  logic       fetch_pop;
  logic       load_pop;
  logic       load_busy;
  gb_rd_req_t fetch_rd_req;
  gb_rd_req_t load_rd_req;
  gb_rd_rsp_t fetch_rd_rsp;

  assign head_post = cmd_post_t'(cmd_head.cmd);
  assign head_load = cmd_valid && (head_post.opcode == OP_POST) && head_post.table_load;
  assign cmd_pop   = fetch_pop || load_pop;

  cpr_ppa_fetch u_fetch (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_abort    (i_abort),
    .i_cmd_valid(cmd_valid && !head_load),
    .i_cmd      (cmd_head),
    .o_cmd_pop  (fetch_pop),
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
    .o_rd_req   (fetch_rd_req),
    .i_rd_ready (i_rd_ready && !load_busy),
    .i_rd_rsp   (fetch_rd_rsp),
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
      OUT_MXINT8, OUT_MXFP8: begin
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

  // Function beats of one route and format share the pipeline. A PPA that
  // holds the table engine alone takes a beat every LUT_GROUPS cycles, and
  // with one group one cycle is left free where the function changes, so
  // that the port presents one function at a time. A PPA that shares it
  // takes a function beat in the cycles its share leaves unblocked.
  func_route_e next_route;
  func_route_e route_r;
  logic        func_gap_r;
  func_e       func_last_r;
  logic        func_ok;
  logic        mode_ok;
  span_t       func_span_r;
  span_t       full_span_r;

  always_comb begin
    next_route = ROUTE_NONE;
    if (rec.func != FUNC_NONE) begin
      next_route = rec.rotary ? ROUTE_POST : ROUTE_PRE;
    end
    if (next_route == ROUTE_NONE) begin
      func_ok = 1'b1;
    end else if (i_lut_alone) begin
      func_ok = !func_gap_r || (LUT_GROUPS == 1 && func_last_r == rec.func);
    end else begin
      func_ok = !func_gap_r && !i_lut_block;
    end
    mode_ok = ((next.desc.fmt == mode_r) && (next_route == route_r)) ||
              (flow_r == '0 && !requant_busy);
  end

  assign room   = wr_room[need_writes] && ev_room[need_event] && mode_ok && func_ok;
  assign accept = next.valid && room;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  beat_ctl_t                    in_beat;
  fi32_t      [DRAIN_LANES-1:0] in_value;
  fi32_t      [DRAIN_LANES-1:0] in_bias;
  logic                         in_negate;
  func_e                        in_func;
  row_idx_t                     scale_row;
  beat_idx_t                    scale_beat;
  fi32_t      [DRAIN_LANES-1:0] in_scale;
  comb_mode_e                   in_comb_mode;
  elem_t      [DRAIN_LANES-1:0] in_comb_elem;
  bexp_t      [ AUX_TABLES-1:0] in_comb_exp;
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
    .o_func       (in_func),
    .o_comb_mode  (in_comb_mode),
    .o_comb_elem  (in_comb_elem),
    .o_comb_exp   (in_comb_exp),
    .i_scale_row  (scale_row),
    .i_scale_beat (scale_beat),
    .o_scale      (in_scale),
    .o_busy       (in_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r    <= '0;
      ev_reserved_r <= '0;
      mode_r        <= OUT_NONE;
      route_r       <= ROUTE_NONE;
      flow_r        <= '0;
      func_gap_r    <= 1'b0;
      func_span_r   <= '0;
      full_span_r   <= '0;
    end else begin
      reserved_r <= reserved_r + (accept ? credit_t'(need_writes) : '0) - credit_t'(wr_pop);
      ev_reserved_r <= ev_reserved_r + ev_credit_t'(accept && need_event) -
                       ev_credit_t'(event_fire);
      flow_r <= flow_r + flow_t'(accept) - flow_t'(out_beat.valid);
      if (accept) begin
        mode_r  <= next.desc.fmt;
        route_r <= next_route;
      end
      func_gap_r <= accept && (next_route != ROUTE_NONE);
      if (accept && next_route != ROUTE_NONE) begin
        func_span_r <= span_t'(FUNC_SPAN);
      end else if (func_span_r != '0) begin
        func_span_r <= func_span_r - span_t'(1);
      end
      if (accept && next_route != ROUTE_NONE && i_lut_alone) begin
        full_span_r <= span_t'(FUNC_SPAN);
      end else if (full_span_r != '0) begin
        full_span_r <= full_span_r - span_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      func_last_r <= rec.func;
    end
  end

  assign o_lut_want = (next.valid && next_route != ROUTE_NONE) || (func_span_r != '0);
  assign o_lut_full = (full_span_r != '0);
  assign o_lut_post = (next_route == ROUTE_POST);

  // ==========================================================================
  // Lanes and function stage
  // ==========================================================================

  cpr_ppa_pipe #(
    .FUNC_LAT(FUNC_LAT)
  ) u_pipe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_route        (route_r),
    .i_beat         (in_beat),
    .i_value        (in_value),
    .i_bias         (in_bias),
    .i_negate       (in_negate),
    .i_func         (in_func),
    .i_comb_mode    (in_comb_mode),
    .i_comb_elem    (in_comb_elem),
    .i_comb_exp     (in_comb_exp),
    .o_scale_row    (scale_row),
    .o_scale_beat   (scale_beat),
    .i_scale        (in_scale),
    .o_beat         (out_beat),
    .o_lut_req_valid(o_lut_req_valid),
    .i_lut_req_ready(i_lut_req_ready),
    .o_lut_req_func (o_lut_req_func),
    .o_lut_req_value(o_lut_req_value),
    .i_lut_rsp_valid(i_lut_rsp_valid),
    .i_lut_rsp_value(i_lut_rsp_value)
  );

  // ==========================================================================
  // Output: MXINT8 and MXFP8 requantization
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
    .i_valid    (out_beat.valid && out_beat.desc.fmt inside {OUT_MXINT8, OUT_MXFP8}),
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
                    !(out_beat.desc.fmt inside {OUT_MXINT8, OUT_MXFP8});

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

  tag_event_t load_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
    end else begin
      event_r <= '{valid: event_fire, tag: event_head.tag};
      if (load_done.valid) begin
        event_r <= load_done;
      end
    end
  end

  assign o_release = event_r;
  assign o_complete = event_r;

  // ==========================================================================
  // Activity
  // ==========================================================================
  logic idle;

  assign idle   = !fetch_busy && !in_busy && (flow_r == '0) && !requant_busy &&
                  (wrq_count == '0) && (outstanding_r == '0) && (ev_reserved_r == '0) &&
                  !event_r.valid;
  assign o_busy = (cmd_count != '0) || !idle || load_busy;

  // The engine counts a PPA's lookups from acceptance to their last result,
  // and a function beat that waits only for its share of the engine
  assign o_lut_busy  = (func_span_r != '0) || (flow_r != '0 && route_r != ROUTE_NONE) ||
                       load_busy;
  assign o_lut_stall = next.valid && next_route != ROUTE_NONE && mode_ok && !func_ok;

  // ==========================================================================
  // Table load
  // ==========================================================================
  cpr_ppa_tload u_tload (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cmd_valid (head_load),
    .i_cmd       (cmd_head),
    .i_idle      (idle),
    .o_cmd_pop   (load_pop),
    .o_rd_req    (load_rd_req),
    .i_rd_ready  (i_rd_ready),
    .i_rd_rsp    (i_rd_rsp),
    .o_load_valid(o_load_valid),
    .o_load_first(o_load_first),
    .o_load_func (o_load_func),
    .o_load_data (o_load_data),
    .o_done      (load_done),
    .o_busy      (load_busy)
  );

  assign o_rd_req     = load_busy ? load_rd_req : fetch_rd_req;
  assign fetch_rd_rsp = '{valid: i_rd_rsp.valid && !load_busy, data: i_rd_rsp.data};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Shadow state of the checks below, not part of the design
  localparam int unsigned EVENT_COUNT_W = 32;

  row_idx_t                      expect_row_r;
  beat_idx_t                     expect_beat_r;
  logic      [EVENT_COUNT_W-1:0] last_tiles_r;
  logic      [EVENT_COUNT_W-1:0] events_r;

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
      last_tiles_r <= last_tiles_r + EVENT_COUNT_W'(accept && need_event);
      events_r     <= events_r + EVENT_COUNT_W'(event_fire);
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
    i_drain.valid |-> i_drain.desc.fmt inside {OUT_MXINT8, OUT_MXFP8, OUT_FI32, OUT_NONE});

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

  // The bound can be the counter's largest value
  /* verilator lint_off CMPCONST */
  a_flow_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flow_r <= flow_t'(CTL_LAT + 1));
  /* verilator lint_on CMPCONST */

  a_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_busy |-> idle && !fetch_rd_req.valid && !(load_done.valid && event_fire));

  a_route_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && next_route != route_r |-> flow_r == '0);

endmodule
