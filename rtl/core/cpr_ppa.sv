// ============================================================================
// cpr_ppa.sv  Post-processing array of one matrix core
// ============================================================================
module cpr_ppa
  import cpr_pkg::*;
  import cpr_core_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Accumulator drain
  input  acc_drain_t i_drain,
  output logic       o_drain_ready,

  // gbuf write port
  output gb_wr_req_t o_wr_req,
  input  logic       i_wr_ready,
  input  logic       i_wr_done,

  // gbuf read port
  output gb_rd_req_t o_rd_req,
  // The built stages read nothing from the gbuf
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp,
  /* verilator lint_on UNUSEDSIGNAL */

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
  localparam int unsigned WRQ_DEPTH = (BLOCK >= 16) ? 6 : 8;
  localparam int unsigned EVQ_DEPTH = 4;
  localparam int unsigned CNT_W = 8;
  localparam int unsigned PUSH_W = $clog2(PUSH + 1);
  localparam int unsigned WRQ_CNT_W = $clog2(WRQ_DEPTH + 1);
  localparam int unsigned EVQ_CNT_W = $clog2(EVQ_DEPTH + 1);
  localparam int unsigned EVENT_W = TAG_W + CNT_W;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [PUSH_W-1:0] push_cnt_t;
  typedef logic [WRQ_CNT_W:0] credit_t;
  typedef logic [EVQ_CNT_W:0] ev_credit_t;
  typedef logic [DRAIN_BEAT_W-1:0] beat_idx_t;

  typedef struct packed {
    tag_t tag;
    cnt_t target;
  } event_t;

  // ==========================================================================
  // Drain acceptance
  // ==========================================================================
  // Writes and events that a beat will cause are reserved when it is taken,
  // so that the pipeline behind never stalls. A beat of another output
  // format waits until the pipeline is empty, which keeps the write and
  // event sources one at a time.
  credit_t    reserved_r;
  ev_credit_t ev_reserved_r;
  out_fmt_e   mode_r;
  logic       in_valid_r;
  acc_drain_t in_beat_r;
  logic       requant_busy;
  logic       wr_pop;
  logic       event_fire;
  push_cnt_t  need_writes;
  logic       need_event;
  logic       accept_ok;
  logic       accept;

  always_comb begin
    need_writes = '0;
    case (i_drain.desc.fmt)
      OUT_MXINT8: begin
        need_writes = push_cnt_t'(i_drain.beat == beat_idx_t'(DRAIN_BEATS - 1)) +
                      push_cnt_t'(i_drain.last);
      end
      OUT_FI32: begin
        need_writes = push_cnt_t'(FI32_BEAT_WORDS);
      end
      default: begin
      end
    endcase
    need_event = i_drain.last && i_drain.desc.last_tile;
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

  assign accept_ok = wr_room[need_writes] && ev_room[need_event] &&
                     ((i_drain.desc.fmt == mode_r) || !(in_valid_r || requant_busy));

  assign o_drain_ready = i_rst_n && (!i_drain.valid || accept_ok);
  assign accept = i_drain.valid && o_drain_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r    <= '0;
      ev_reserved_r <= '0;
      mode_r        <= OUT_NONE;
    end else begin
      reserved_r <= reserved_r + (accept ? credit_t'(need_writes) : '0) - credit_t'(wr_pop);
      ev_reserved_r <= ev_reserved_r + ev_credit_t'(accept && need_event) -
                       ev_credit_t'(event_fire);
      if (accept) begin
        mode_r <= i_drain.desc.fmt;
      end
    end
  end

  // ==========================================================================
  // Input stage
  // ==========================================================================
  acc_drain_t input_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_beat_r <= i_drain;
    end
  end

  always_comb begin
    input_beat       = in_beat_r;
    input_beat.valid = in_valid_r;
  end

  // ==========================================================================
  // Bias stage (pass-through, no bias source is built)
  // ==========================================================================
  acc_drain_t bias_beat;

  assign bias_beat = input_beat;

  // ==========================================================================
  // Rescale stage (pass-through, no scale source is built)
  // ==========================================================================
  acc_drain_t rescale_beat;

  assign rescale_beat = bias_beat;

  // ==========================================================================
  // Rotary stage (pass-through, no cos and sin source is built)
  // ==========================================================================
  acc_drain_t rotary_beat;

  assign rotary_beat = rescale_beat;

  // ==========================================================================
  // Function stage (pass-through, no table port is built)
  // ==========================================================================
  acc_drain_t function_beat;

  assign function_beat = rotary_beat;

  // ==========================================================================
  // Combine stage (pass-through, no tensor source is built)
  // ==========================================================================
  acc_drain_t combine_beat;

  assign combine_beat = function_beat;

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
    .i_valid    (combine_beat.valid && combine_beat.desc.fmt == OUT_MXINT8),
    .i_beat     (combine_beat),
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

  assign fi32_valid = combine_beat.valid && combine_beat.desc.fmt == OUT_FI32;
  assign fi32_base  = combine_beat.desc.out_addr +
                      gaddr_t'(combine_beat.row) * gaddr_t'(FI32_ROW_WORDS) +
                      gaddr_t'(combine_beat.beat) * gaddr_t'(FI32_BEAT_WORDS);

  for (genvar k = 0; k < FI32_BEAT_WORDS; k++) begin : g_fi32_word
    assign fi32_addr[k] = fi32_base + gaddr_t'(k);
    assign fi32_word[k] = combine_beat.value[k*FI32_PER_WORD+:FI32_PER_WORD];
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

  assign beat_end = combine_beat.valid && combine_beat.last && combine_beat.desc.last_tile &&
                    (combine_beat.desc.fmt != OUT_MXINT8);

  always_comb begin
    event_push = 1'b0;
    event_in   = '{tag: combine_beat.desc.tag, target: pushed_r + cnt_t'(push_count)};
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
  // Read port, not used by the built stages
  // ==========================================================================
  assign o_rd_req = '0;

  // ==========================================================================
  // Activity
  // ==========================================================================
  assign o_busy = in_valid_r || requant_busy || wrq_count != '0 || outstanding_r != '0 ||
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
        if (i_drain.last) begin
          expect_row_r  <= '0;
          expect_beat_r <= '0;
        end else if (i_drain.beat == beat_idx_t'(DRAIN_BEATS - 1)) begin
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
    accept |-> i_drain.row == expect_row_r && i_drain.beat == expect_beat_r);

  a_drain_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_drain.last |->
      row_cnt_t'(i_drain.row) + row_cnt_t'(1) == i_drain.desc.rows &&
      i_drain.beat == beat_idx_t'(DRAIN_BEATS - 1));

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

  a_rd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rd_req.valid);

endmodule
