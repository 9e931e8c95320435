// ============================================================================
// cpr_ppa_in.sv  PPA input stage: drain or POST beats and their operands
// ============================================================================
module cpr_ppa_in
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_ppa_pkg::*;
#(
  localparam int unsigned IN_POP_W  = $clog2(IN_BEAT_WORDS + 1),
  localparam int unsigned IN_CNT_W  = $clog2(IN_FIFO_DEPTH + 1),
  localparam int unsigned AUX_CNT_W = $clog2(AUX_FIFO_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Accumulator drain
  input  acc_drain_t i_drain,
  output logic       o_drain_ready,

  // Tile records
  input  logic      i_rec_valid,
  input  tile_rec_t i_rec,
  input  word_t     i_rec_words[REC_WORDS],
  output logic      o_rec_pop,
  output logic      o_close,
  output cmd_id_t   o_close_id,

  // Streams
  input  stream_t                 i_in_head  [IN_BEAT_WORDS],
  input  logic    [ IN_CNT_W-1:0] i_in_count,
  output logic    [ IN_POP_W-1:0] o_in_pop,
  input  stream_t                 i_aux_head [AUX_TABLES],
  input  logic    [AUX_CNT_W-1:0] i_aux_count,
  output logic    [AUX_POP_W-1:0] o_aux_pop,

  // Next beat, taken when the output has room for it
  output beat_ctl_t o_next,
  input  logic      i_room,

  // Beat into the lanes
  output beat_ctl_t                   o_beat,
  output fi32_t     [DRAIN_LANES-1:0] o_value,
  output fi32_t     [DRAIN_LANES-1:0] o_bias,
  output logic                        o_negate,
  output func_e                       o_func,
  output comb_mode_e                  o_comb_mode,
  output elem_t     [DRAIN_LANES-1:0] o_comb_elem,
  output bexp_t     [   AUX_TABLES-1:0] o_comb_exp,

  // Rescale operand of the beat that reaches the lane multipliers next,
  // ADD_LAT cycles after it was taken
  input  row_idx_t                    i_scale_row,
  input  logic      [DRAIN_BEAT_W-1:0] i_scale_beat,
  output fi32_t     [ DRAIN_LANES-1:0] o_scale,

  output logic o_busy
);

  localparam int unsigned LAST_BEAT = DRAIN_BEATS - 1;

  typedef logic [DRAIN_BEAT_W-1:0] beat_idx_t;
  typedef logic [BLOCK_W-1:0] col_t;

  // Column of a lane in the beat. Beats times lanes is BLOCK, so the
  // column never wraps.
  function automatic col_t column(beat_idx_t beat, int unsigned lane);
    return col_t'(int'(beat) * DRAIN_LANES + lane);
  endfunction

  // ==========================================================================
  // Records of a closed command
  // ==========================================================================
  // The MPA closes an aborted TMATMUL on its tile in progress. Records
  // already built for later tiles of the command are dropped here with the
  // auxiliary rows fetched for them.
  logic     skip_valid_r;
  cmd_id_t  skip_id_r;
  logic     skip_head;
  logic     skip_busy_r;
  logic [BLOCK_W+1:0] skip_left_r;
  logic [AUX_POP_W-1:0] skip_pop;
  logic     skip_end;
  logic     rec_ok;

  assign skip_head = i_rec_valid && skip_valid_r && (i_rec.id == skip_id_r);
  assign rec_ok    = i_rec_valid && !skip_head;

  always_comb begin
    skip_pop = '0;
    if (skip_busy_r && skip_left_r != '0) begin
      if (skip_left_r >= (BLOCK_W + 2)'(2) && i_aux_count >= AUX_CNT_W'(2)) begin
        skip_pop = AUX_POP_W'(2);
      end else if (i_aux_count != '0) begin
        skip_pop = AUX_POP_W'(1);
      end
    end
    skip_end = skip_busy_r && (skip_left_r == '0);
  end

  // ==========================================================================
  // Next beat
  // ==========================================================================
  row_idx_t  post_row_r;
  beat_idx_t post_beat;
  logic      rot_gap_r;
  logic      scale_free;
  logic      row_end;
  logic      in_ok;
  logic      aux_ok;
  logic      ready_tm;
  logic      accept;
  beat_ctl_t next;

  always_comb begin
    next = '0;
    if (i_rec.post) begin
      next.row  = post_row_r;
      next.beat = post_beat;
      next.last = (row_cnt_t'(post_row_r) + row_cnt_t'(1) == i_rec.desc.rows) &&
                  (post_beat == beat_idx_t'(LAST_BEAT));
      next.desc = i_rec.desc;
    end else begin
      next.row  = i_drain.row;
      next.beat = i_drain.beat;
      next.last = i_drain.last;
      next.desc = i_drain.desc;
    end
    row_end = (next.beat == beat_idx_t'(LAST_BEAT));

    in_ok  = !i_rec.post ||
             (i_rec.in_fi32 ? (i_in_count >= IN_CNT_W'(IN_BEAT_WORDS)) : (i_in_count != '0));
    aux_ok = i_rec.rotary ? (i_aux_count >= AUX_CNT_W'(2)) :
             (i_rec.combine != COMB_NONE) ? (i_aux_count != '0) : 1'b1;
    // A rotary beat holds the lane multipliers for two cycles, so the cycle
    // after it takes no beat of any kind
    ready_tm  = rec_ok && in_ok && aux_ok && !rot_gap_r && (!next.last || scale_free);
    next.valid = ready_tm && (i_rec.post || i_drain.valid);
  end

  assign o_next        = next;
  assign accept        = next.valid && i_room;
  assign o_drain_ready = i_rst_n && (!i_drain.valid || (!i_rec.post && ready_tm && i_room));
  assign o_rec_pop     = (accept && next.last) || skip_end;
  assign o_close       = accept && next.last && !i_rec.post && i_drain.desc.last_tile &&
                         !i_rec.last;
  assign o_close_id    = i_rec.id;

  always_comb begin
    o_in_pop = '0;
    if (accept && i_rec.post) begin
      if (i_rec.in_fi32) begin
        o_in_pop = IN_POP_W'(IN_BEAT_WORDS);
      end else if (row_end) begin
        o_in_pop = IN_POP_W'(1);
      end
    end
    o_aux_pop = skip_pop;
    if (accept && row_end) begin
      if (i_rec.rotary) begin
        o_aux_pop = AUX_POP_W'(2);
      end else if (i_rec.combine != COMB_NONE) begin
        o_aux_pop = AUX_POP_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_row_r   <= '0;
      rot_gap_r    <= 1'b0;
      skip_valid_r <= 1'b0;
      skip_busy_r  <= 1'b0;
    end else begin
      rot_gap_r <= accept && i_rec.rotary;
      if (accept && i_rec.post) begin
        if (next.last) begin
          post_row_r <= '0;
        end else if (row_end) begin
          post_row_r <= post_row_r + row_idx_t'(1);
        end
      end
      if (o_close) begin
        skip_valid_r <= 1'b1;
        skip_id_r    <= i_rec.id;
      end else if (i_rec_valid && !skip_head) begin
        skip_valid_r <= 1'b0;
      end
      if (skip_end) begin
        skip_busy_r <= 1'b0;
      end else if (skip_head && !skip_busy_r) begin
        skip_busy_r <= 1'b1;
        skip_left_r <= (BLOCK_W + 2)'(i_rec.desc.rows) *
                       (i_rec.rotary ? (BLOCK_W + 2)'(2) :
                        (i_rec.combine != COMB_NONE) ? (BLOCK_W + 2)'(1) : '0);
      end else if (skip_busy_r) begin
        skip_left_r <= skip_left_r - (BLOCK_W + 2)'(skip_pop);
      end
    end
  end

  // Beat of a POST row
  // A row of one beat has no beat counter. A reset flop that never leaves
  // zero is kept as a constant by synthesis and has no partner in the
  // equivalence proof.
  if (DRAIN_BEATS > 1) begin : g_post_beat
    beat_idx_t post_beat_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        post_beat_r <= '0;
      end else if (accept && i_rec.post) begin
        if (next.last) begin
          post_beat_r <= '0;
        end else if (row_end) begin
          post_beat_r <= '0;
        end else begin
          post_beat_r <= post_beat_r + beat_idx_t'(1);
        end
      end
    end

    assign post_beat = post_beat_r;
  end else begin : g_one_beat
    assign post_beat = '0;
  end

  // ==========================================================================
  // Values
  // ==========================================================================
  // An MX element enters as the FI32 fraction m at exponent E, which the
  // bias adder normalizes. An MXFP8 element enters as its significand, at
  // most 15, already rounded where its exponent falls below -128. The mask
  // code of a masked tensor is -128 in MXINT8 and 0xFF in MXFP8.
  fi32_t [DRAIN_LANES-1:0] value;

  always_comb begin
    for (int l = 0; l < DRAIN_LANES; l++) begin
      elem_t elem;
      // A POST beat is post_beat, which keeps the record's select off the
      // path of the element decode
      elem = i_in_head[0].word[column(post_beat, l)*ELEM_W+:ELEM_W];
      // The MXFP8 decode is the longest path, so its select comes first
      if (i_rec.post && i_rec.in_fp8 && !(i_rec.in_masked && elem == E4M3_MASK)) begin
        value[l] = e4m3_value(elem, i_in_head[0].exp);
      end else if (!i_rec.post) begin
        value[l] = i_drain.value[l];
      end else if (i_rec.in_fi32) begin
        value[l] = i_in_head[l/FI32_PER_WORD].word[(l%FI32_PER_WORD)*FI32_W+:FI32_W];
      end else if (i_rec.in_fp8) begin
        value[l] = FI32_MASK;
      end else begin
        if (i_rec.in_masked && elem == -8'sd128) begin
          value[l] = FI32_MASK;
        end else begin
          value[l] = '{exp: i_in_head[0].exp, frac: FRAC_W'(elem)};
        end
      end
    end
  end

  // ==========================================================================
  // Bias operand
  // ==========================================================================
  // The record holds the tile's values from its first row or lane on. A
  // vector along the lanes gives each lane the value of its column, and a
  // vector along the rows one value to the whole beat.
  fi32_t [      BLOCK-1:0] bias_vals;
  fi32_t [      BLOCK-1:0] scale_vals;
  fi32_t                   bias_row;
  fi32_t [DRAIN_LANES-1:0] bias;

  // The slice offset was spent by the fetch when it stored the values
  function automatic fi32_t vec_pick(vec_mode_e mode, logic by_lane, fi32_t imm,
                                     fi32_t lane_value, fi32_t row_value, fi32_t off);
    case (mode)
      VEC_OFF: return off;
      VEC_IMM: return imm;
      default: return by_lane ? lane_value : row_value;
    endcase
  endfunction

  always_comb begin
    for (int w = 0; w < FI32_ROW_WORDS; w++) begin
      bias_vals[w*FI32_PER_WORD+:FI32_PER_WORD]  = i_rec_words[w];
      scale_vals[w*FI32_PER_WORD+:FI32_PER_WORD] = i_rec_words[FI32_ROW_WORDS+w];
    end
    bias_row = bias_vals[next.row];
    for (int l = 0; l < DRAIN_LANES; l++) begin
      bias[l] = vec_pick(i_rec.bias.mode, i_rec.bias.by_lane, i_rec.bias.imm,
                         bias_vals[column(next.beat, l)], bias_row, FI32_ZERO);
    end
  end

  // ==========================================================================
  // Rescale operand
  // ==========================================================================
  // The rescale operand is picked when its beat reaches the lane
  // multipliers, from a copy of the record's rescale slice. The copy follows
  // the record and is held for ADD_LAT - 1 cycles after the last beat of a
  // tile is taken, while that tile's beats still need it. The last beat of
  // the next tile waits until then, unless both tiles pick the same value.
  localparam int unsigned SCALE_HOLD = ADD_LAT - 1;

  typedef logic [$clog2(SCALE_HOLD + 1)-1:0] hold_t;

  hold_t                   scale_hold_r;
  vec_mode_e               scale_mode_r;
  logic                    scale_by_lane_r;
  fi32_t                   scale_imm_r;
  fi32_t [      BLOCK-1:0] scale_vals_r;
  logic                    scale_same;
  fi32_t                   scale_row;
  fi32_t [DRAIN_LANES-1:0] scale;

  assign scale_same = (i_rec.scale.mode == scale_mode_r) &&
                      ((i_rec.scale.mode == VEC_OFF) ||
                       ((i_rec.scale.mode == VEC_IMM) && (i_rec.scale.imm == scale_imm_r)));
  assign scale_free = (scale_hold_r == '0) || scale_same;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_hold_r <= '0;
    end else if (accept && next.last) begin
      scale_hold_r <= hold_t'(SCALE_HOLD);
    end else if (scale_hold_r != '0) begin
      scale_hold_r <= scale_hold_r - hold_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (scale_hold_r == '0) begin
      scale_mode_r    <= i_rec.scale.mode;
      scale_by_lane_r <= i_rec.scale.by_lane;
      scale_imm_r     <= i_rec.scale.imm;
      scale_vals_r    <= scale_vals;
    end
  end

  always_comb begin
    scale_row = scale_vals_r[i_scale_row];
    for (int l = 0; l < DRAIN_LANES; l++) begin
      scale[l] = vec_pick(scale_mode_r, scale_by_lane_r, scale_imm_r,
                          scale_vals_r[column(i_scale_beat, l)], scale_row, FI32_ONE);
    end
  end

  // ==========================================================================
  // Rotary and combine operands
  // ==========================================================================
  // Rotary puts the cos element of each pair in the even lane and the sin
  // element in the odd lane. An MXFP8 combine element goes on as its code
  // and is decoded in the lane.
  comb_mode_e              comb_mode;
  elem_t [DRAIN_LANES-1:0] comb_elem;
  bexp_t [   AUX_TABLES-1:0] comb_exp;

  always_comb begin
    comb_mode = COMB_MODE_NONE;
    if (i_rec.rotary) begin
      comb_mode = COMB_MODE_ROT;
    end else if (i_rec.combine == COMB_MUL) begin
      comb_mode = i_rec.comb_fp8 ? COMB_MODE_MUL_FP8 : COMB_MODE_MUL;
    end else if (i_rec.combine == COMB_ADD) begin
      comb_mode = i_rec.comb_fp8 ? COMB_MODE_ADD_FP8 : COMB_MODE_ADD;
    end
    comb_exp[0] = i_aux_head[0].exp;
    comb_exp[1] = i_aux_head[1].exp;
    for (int l = 0; l < DRAIN_LANES; l++) begin
      col_t col;
      col_t even_col;
      col      = column(next.beat, l);
      even_col = col & ~col_t'(1);
      if (i_rec.rotary) begin
        comb_elem[l] = i_aux_head[l%2].word[even_col*ELEM_W+:ELEM_W];
      end else begin
        comb_elem[l] = i_aux_head[0].word[col*ELEM_W+:ELEM_W];
      end
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat.valid <= 1'b0;
    end else begin
      o_beat.valid <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      o_beat.row  <= next.row;
      o_beat.beat <= next.beat;
      o_beat.last <= next.last;
      o_beat.desc <= next.desc;
      o_func      <= i_rec.func;
    end
    o_value     <= value;
    o_bias      <= bias;
    o_negate    <= i_rec.negate;
    o_scale     <= scale;
    o_comb_mode <= comb_mode;
    o_comb_elem <= comb_elem;
    o_comb_exp  <= comb_exp;
  end

  assign o_busy = skip_busy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A drain tile belongs to the head record's command and has its size
  a_drain_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !i_rec.post |->
      i_drain.desc.tag == i_rec.desc.tag && i_drain.desc.rows == i_rec.desc.rows &&
      i_drain.desc.lanes == i_rec.desc.lanes &&
      (i_drain.desc.fmt == OUT_NONE || i_drain.desc.out_addr == i_rec.desc.out_addr));

  // An MXFP8 input beat reads its row word as the MXINT8 input does
  a_fp8_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_rec.post && i_rec.in_fp8 |-> !i_rec.in_fi32 && o_in_pop == IN_POP_W'(row_end));

  a_skip_no_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_busy_r |-> !accept);

`ifndef SYNTHESIS
  // Rescale operand as picked from the record when the beat is taken, and
  // the beats taken since reset, the reference of the checks below and not
  // part of the design. Values of lanes outside a slice are unknown in both.
  fi32_t [DRAIN_LANES-1:0] scale_taken;
  logic  [    ADD_LAT:0]   taken_r;

  always_comb begin
    for (int l = 0; l < DRAIN_LANES; l++) begin
      scale_taken[l] = vec_pick(i_rec.scale.mode, i_rec.scale.by_lane, i_rec.scale.imm,
                                scale_vals[column(next.beat, l)], scale_vals[next.row], FI32_ONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else begin
      taken_r <= {taken_r[ADD_LAT-1:0], accept};
    end
  end

  a_scale_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    taken_r[ADD_LAT-1] |->
      i_scale_row == $past(next.row, ADD_LAT) && i_scale_beat == $past(next.beat, ADD_LAT));

  a_scale_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    taken_r[ADD_LAT] |-> o_scale === $past(scale_taken, ADD_LAT + 1));
`endif

endmodule
