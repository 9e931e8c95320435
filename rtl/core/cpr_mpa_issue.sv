// ============================================================================
// cpr_mpa_issue.sv  Streamed row issue and accumulator interlocks
// ============================================================================
module cpr_mpa_issue
  import cpr_pkg::*;
  import cpr_core_pkg::*;
  import cpr_mpa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // K steps, whose addresses only the fetch walker reads
  input  logic      i_step_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  mpa_step_t i_step,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic      o_step_pop,

  // Operands
  input  logic  i_stat_loaded,
  output logic  o_stat_claim,
  input  logic  i_row_valid,
  input  word_t i_row_word,
  output logic  o_row_pop,
  input  logic  i_exp_valid,
  input  word_t i_exp_word,
  output logic  o_exp_pop,

  // Accumulator buffers
  input logic [1:0] i_buf_done,
  input logic       i_abort,

  output mpa_operand_t o_operand,
  output logic         o_stat_swap,
  output logic         o_stall,
  output logic         o_busy
);

  localparam int unsigned WAIT_W = $clog2(ACC_RMW_LATENCY + 1);
  typedef logic [WAIT_W-1:0] wait_t;

  // ==========================================================================
  // Issue decision
  // ==========================================================================
  row_idx_t       row_r;
  logic     [1:0] buf_busy_r;
  logic           next_buf_r;
  logic           tile_buf_r;
  wait_t          rmw_wait_r;

  logic           start;
  logic           last_row;
  logic           start_ok;
  logic           issue;
  logic           row_buf;
  logic           tile_start;
  logic           tile_end;
  logic           close_now;
  logic           abort_hold_r;
  logic           closing_r;
  logic           discard_r;

  assign start = (row_r == '0);
  assign last_row = (row_cnt_t'(row_r) == i_step.strm_rows - row_cnt_t'(1));
  assign row_buf = (start && i_step.first) ? next_buf_r : tile_buf_r;

  // Abort closes the command on the next tile that starts here, or on the
  // tile in progress if the sequencer already marked it last. The steps the
  // sequencer built beyond that tile are consumed without reaching the ACC.
  assign tile_start = start && i_step.first;
  assign tile_end = last_row && i_step.last;
  assign close_now  = tile_start && (i_abort || abort_hold_r) && !discard_r &&
                      !i_step.desc.last_tile;

  // A first K step opens the next tile buffer once the ACC has drained it. A
  // later K step must keep every row at least ACC_RMW_LATENCY cycles behind
  // the previous update of the same row.
  always_comb begin
    start_ok = i_stat_loaded && i_exp_valid;
    if (!discard_r && i_step.first) begin
      start_ok = start_ok && !buf_busy_r[next_buf_r];
    end else if (!discard_r) begin
      start_ok = start_ok && (rmw_wait_r == '0);
    end
  end

  assign issue        = i_step_valid && i_row_valid && (!start || start_ok);
  assign o_step_pop   = issue && last_row;
  assign o_exp_pop    = issue && last_row;
  assign o_stat_claim = issue && start;
  assign o_row_pop    = issue && (i_step.strm_fmt == FMT_MXINT8 || row_r[0] || last_row);
  assign o_stall      = i_step_valid && !issue;
  assign o_busy       = |buf_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r        <= '0;
      buf_busy_r   <= '0;
      next_buf_r   <= 1'b0;
      tile_buf_r   <= 1'b0;
      rmw_wait_r   <= '0;
      abort_hold_r <= 1'b0;
      closing_r    <= 1'b0;
      discard_r    <= 1'b0;
    end else begin
      if (issue && tile_end && i_step.desc.last_tile) begin
        abort_hold_r <= 1'b0;
      end else if (i_abort && i_step_valid) begin
        abort_hold_r <= 1'b1;
      end
      if (issue && close_now) begin
        closing_r <= 1'b1;
      end else if (issue && tile_end) begin
        closing_r <= 1'b0;
      end
      if (issue && tile_end && (closing_r || close_now)) begin
        discard_r <= 1'b1;
      end else if (issue && tile_end && i_step.desc.last_tile) begin
        discard_r <= 1'b0;
      end
      if (issue) begin
        row_r <= last_row ? '0 : row_r + row_idx_t'(1);
      end
      if (issue && tile_start && !discard_r) begin
        next_buf_r <= !next_buf_r;
        tile_buf_r <= next_buf_r;
      end
      for (int b = 0; b < 2; b++) begin
        if (issue && tile_start && !discard_r && next_buf_r == 1'(b)) begin
          buf_busy_r[b] <= 1'b1;
        end else if (i_buf_done[b]) begin
          buf_busy_r[b] <= 1'b0;
        end
      end
      if (issue && last_row && !discard_r) begin
        rmw_wait_r <= (i_step.strm_rows < row_cnt_t'(ACC_RMW_LATENCY))
                    ? wait_t'(row_cnt_t'(ACC_RMW_LATENCY) - i_step.strm_rows) : '0;
      end else if (rmw_wait_r != '0) begin
        rmw_wait_r <= rmw_wait_r - wait_t'(1);
      end
    end
  end

  // ==========================================================================
  // Operand register
  // ==========================================================================
  elem_t [BLOCK-1:0] row_elem;

  always_comb begin
    for (int e = 0; e < BLOCK; e++) begin
      if (i_step.strm_fmt == FMT_MXINT4) begin
        row_elem[e] = elem_t'(elem4_t'(i_row_word[32'(row_r[0])*BLOCK*ELEM4_W+e*ELEM4_W+:ELEM4_W]));
      end else begin
        row_elem[e] = elem_t'(i_row_word[e*ELEM_W+:ELEM_W]);
      end
    end
  end

  logic         operand_valid_r;
  logic         swap_r;
  mpa_operand_t operand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_valid_r <= 1'b0;
      swap_r          <= 1'b0;
    end else begin
      operand_valid_r <= issue && !discard_r;
      swap_r          <= issue && start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      operand_r.valid      <= 1'b1;
      operand_r.stat_fmt   <= i_step.stat_fmt;
      operand_r.lanes      <= i_step.stat_rows;
      operand_r.buf_sel    <= row_buf;
      operand_r.row        <= row_r;
      operand_r.first      <= i_step.first;
      operand_r.last       <= i_step.last;
      operand_r.desc_valid <= start && i_step.first;
      operand_r.desc       <= i_step.desc;
      if (close_now) begin
        operand_r.desc.last_tile <= 1'b1;
      end
      operand_r.exp  <= bexp_t'(i_exp_word[32'(row_r)*EXP_W+:EXP_W]);
      operand_r.elem <= row_elem;
    end
  end

  always_comb begin
    o_operand       = operand_r;
    o_operand.valid = operand_valid_r;
  end

  assign o_stat_swap = swap_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_step_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_step_valid |-> i_step.strm_rows != '0 && i_step.strm_rows <= row_cnt_t'(BLOCK));

  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_buf_done[0] |-> buf_busy_r[0]) and (i_buf_done[1] |-> buf_busy_r[1]));

  a_open_free_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && tile_start && !discard_r |-> !buf_busy_r[next_buf_r]);

  a_close_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && close_now |-> !closing_r);

  a_discard_whole_tiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(discard_r) |-> row_r == '0);

  a_step_in_open_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !i_step.first && !discard_r |-> buf_busy_r[tile_buf_r]);

  a_wait_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_wait_r < wait_t'(ACC_RMW_LATENCY));

endmodule
