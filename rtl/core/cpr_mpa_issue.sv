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

  // Tiles in order, the head being the next tile to start
  input  logic      i_tile_valid,
  input  mpa_tile_t i_tile,
  output logic      o_tile_pop,
  input  logic      i_seq_idle,

  // Operands
  input  logic     i_stat_loaded,
  output logic     o_stat_claim,
  input  logic     i_row_valid,
  input  word_t    i_row_word,
  input  exp_adj_t i_row_adjust,
  output logic     o_row_pop,
  input  logic     i_exp_valid,
  input  word_t    i_exp_word,
  output logic     o_exp_pop,

  // Accumulator buffers
  input logic [ACC_BUFS-1:0] i_row_free,
  input logic [ACC_BUFS-1:0] i_buf_done,
  input logic                i_abort,

  // Partial-sum preload
  output acc_load_t o_load,
  input  logic      i_load_ready,
  input  logic      i_load_here,
  input  logic      i_load_row,

  output mpa_operand_t o_operand,
  output logic         o_stat_swap,
  output logic         o_stall,
  output logic         o_busy
);

  localparam int unsigned WAIT_W = $clog2(ACC_RMW_LATENCY + 1);
  localparam int unsigned BUF_SEL_W = $clog2(ACC_BUFS);
  typedef logic [WAIT_W-1:0] wait_t;

  // Rows of preload jobs, counted freely. Two jobs of up to BLOCK rows can
  // be open, and a job's count may trail its start by the rows of the job
  // before it, so the difference takes a sign bit beyond 2 x BLOCK.
  localparam int unsigned LOAD_CNT_W = BLOCK_W + 3;
  typedef logic [LOAD_CNT_W-1:0] load_cnt_t;

  // ==========================================================================
  // Issue decision
  // ==========================================================================
  row_idx_t row_r;
  row_cnt_t free_rows_r   [ACC_BUFS];
  logic     next_buf_r;
  logic     tile_buf_r;
  wait_t    rmw_wait_r;
  logic     tile_open_r;
  logic     forced_r;
  logic     close_r;
  logic     abort_hold_r;
  logic     discard_r;

  logic     start;
  logic     last_row;
  logic     start_ok;
  logic     row_ok;
  logic     issue;
  logic     row_buf;
  logic     tile_start;
  logic     tile_end;
  logic     abort_now;
  logic     close_now;
  logic     row_close;
  row_cnt_t buf_free_rows;

  // Preload state
  logic      head_loaded_r;
  logic      load_open_r;
  load_cnt_t jobs_rows_r;
  load_cnt_t loaded_total_r;
  load_cnt_t here_total_r;
  load_cnt_t head_base_r;
  load_cnt_t open_base_r;
  load_cnt_t load_base;
  logic      rows_pending;
  logic      load_buf_r;
  row_cnt_t  load_rows_r;
  logic      load_here;
  logic      load_start;
  logic      load_start_r;
  gaddr_t    load_addr_r;
  logic      tile_pop;
  logic      tile_drop;

  assign start = (row_r == '0);
  assign last_row = (row_cnt_t'(row_r) == i_step.strm_rows - row_cnt_t'(1));
  assign tile_start = start && i_step.first;
  assign tile_end = last_row && i_step.last;
  assign row_buf = tile_start ? next_buf_r : tile_buf_r;

  // Abort ends the command on the tile in progress: its last K step carries
  // close. With no tile in progress, the next tile to start is the closing
  // one. The steps the sequencer built beyond it are consumed without
  // reaching the ACC.
  assign abort_now = i_abort || abort_hold_r;
  assign close_now = tile_start && abort_now && !discard_r && !i_step.desc.last_tile;
  assign row_close = i_step.last && !discard_r && !i_step.desc.last_tile && !forced_r &&
                     (close_r || (tile_open_r && abort_now));

  // A first K step writes its rows without reading them, so it may enter a
  // buffer whose previous tile is still draining, row by row behind the
  // drain. Its final row waits for the whole drain, so that the later K
  // steps and the next drain find the buffer to themselves. The free counts
  // trail the ACC by the pulse register, which only delays the issue. A
  // later K step keeps every row ACC_RMW_LATENCY cycles behind its previous
  // update.
  assign buf_free_rows = free_rows_r[row_buf];

  always_comb begin
    start_ok = i_stat_loaded && i_exp_valid;
    if (!discard_r && !i_step.first) begin
      start_ok = start_ok && (rmw_wait_r == '0);
    end
    if (i_step.first) begin
      start_ok = start_ok && i_tile_valid && (i_tile.tag == i_step.desc.tag);
    end
  end

  // A preload tile reads its rows in the first K step, so that step waits
  // for the whole drain of the buffer and then for the words of each row.
  // A row that is not written yet when it reaches the ACC is passed to the
  // lanes by the loader. Another tile does not start while the preload of
  // an earlier tile, one that an abort has discarded, still writes the
  // buffer, and a preload tile also waits for the rows of the jobs before
  // its own, so that the loader's oldest job is its own.
  always_comb begin
    row_ok = 1'b1;
    if (!discard_r && i_step.first) begin
      if (i_step.desc.preload) begin
        row_ok = (buf_free_rows == row_cnt_t'(BLOCK)) && load_here &&
                 ($signed(here_total_r - load_base) > $signed(load_cnt_t'(row_r))) &&
                 ($signed(loaded_total_r - load_base) >= 0);
      end else begin
        row_ok = (last_row ? (buf_free_rows == row_cnt_t'(BLOCK))
                           : (row_cnt_t'(row_r) < buf_free_rows)) &&
                 !(tile_start && rows_pending);
      end
    end
  end

  assign issue        = i_step_valid && i_row_valid && (!start || start_ok) && row_ok;
  assign o_step_pop   = issue && last_row;
  assign o_exp_pop    = issue && last_row;
  assign o_stat_claim = issue && start;
  assign o_row_pop    = issue && (i_step.strm_fmt == FMT_MXINT8 || row_r[0] || last_row);
  assign o_stall      = i_step_valid && !issue;

  assign o_busy = tile_open_r || rows_pending || (free_rows_r[0] != row_cnt_t'(BLOCK)) ||
                  (free_rows_r[1] != row_cnt_t'(BLOCK));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r        <= '0;
      next_buf_r   <= 1'b0;
      tile_buf_r   <= 1'b0;
      rmw_wait_r   <= '0;
      tile_open_r  <= 1'b0;
      forced_r     <= 1'b0;
      close_r      <= 1'b0;
      abort_hold_r <= 1'b0;
      discard_r    <= 1'b0;
    end else begin
      if (issue && tile_end && i_step.cmd_end) begin
        abort_hold_r <= 1'b0;
      end else if (i_abort && (i_step_valid || tile_open_r)) begin
        abort_hold_r <= 1'b1;
      end
      if (issue && tile_end) begin
        forced_r <= 1'b0;
        close_r  <= 1'b0;
      end else if (issue) begin
        forced_r <= forced_r || close_now;
        close_r  <= close_r || row_close;
      end
      if (issue && tile_end) begin
        discard_r <= !i_step.cmd_end && (discard_r || forced_r || close_now || row_close);
      end
      if (issue && tile_end) begin
        tile_open_r <= 1'b0;
      end else if (issue && tile_start && !discard_r) begin
        tile_open_r <= 1'b1;
      end
      if (issue) begin
        row_r <= last_row ? '0 : row_r + row_idx_t'(1);
      end
      if (issue && tile_start && !discard_r) begin
        next_buf_r <= !next_buf_r;
        tile_buf_r <= next_buf_r;
      end
      if (issue && last_row && !discard_r) begin
        rmw_wait_r <= (i_step.strm_rows < row_cnt_t'(ACC_RMW_LATENCY))
                    ? wait_t'(row_cnt_t'(ACC_RMW_LATENCY) - i_step.strm_rows) : '0;
      end else if (rmw_wait_r != '0) begin
        rmw_wait_r <= rmw_wait_r - wait_t'(1);
      end
    end
  end

  // Free rows of each buffer for the next tile, empty from the issue of a
  // tile's final row until the ACC drains it
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < ACC_BUFS; b++) begin
      if (!i_rst_n) begin
        free_rows_r[b] <= row_cnt_t'(BLOCK);
      end else if (issue && tile_end && !discard_r && row_buf == BUF_SEL_W'(b)) begin
        free_rows_r[b] <= '0;
      end else if (i_buf_done[b]) begin
        free_rows_r[b] <= row_cnt_t'(BLOCK);
      end else if (i_row_free[b]) begin
        free_rows_r[b] <= free_rows_r[b] + row_cnt_t'(1);
      end
    end
  end

  // ==========================================================================
  // Preload control
  // ==========================================================================
  // The head of the tile queue is the next tile to start, and it goes to
  // next_buf_r. Its preload job starts once the ACC can take it, which may
  // be while rows of the job before it are still written. Rows are reported
  // in job order, and each job knows the count at which its rows begin.
  assign tile_pop     = issue && tile_start;
  assign tile_drop    = i_tile_valid && !tile_pop &&
                        ((i_step_valid && i_step.first && start && (i_tile.tag != i_step.desc.tag)) ||
                         (!i_step_valid && i_seq_idle));
  assign o_tile_pop   = tile_pop || tile_drop;
  assign load_here    = tile_start ? head_loaded_r : load_open_r;
  assign load_base    = tile_start ? head_base_r : open_base_r;
  assign rows_pending = (loaded_total_r != jobs_rows_r);
  assign load_start   = i_tile_valid && i_tile.preload && !head_loaded_r && !o_tile_pop &&
                        i_load_ready && !load_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_loaded_r  <= 1'b0;
      load_open_r    <= 1'b0;
      load_start_r   <= 1'b0;
      jobs_rows_r    <= '0;
      loaded_total_r <= '0;
      here_total_r   <= '0;
    end else begin
      load_start_r <= load_start;
      if (o_tile_pop) begin
        head_loaded_r <= 1'b0;
      end else if (load_start) begin
        head_loaded_r <= 1'b1;
      end
      if (load_start) begin
        jobs_rows_r <= jobs_rows_r + load_cnt_t'(i_tile.rows);
      end
      if (i_load_row) begin
        loaded_total_r <= loaded_total_r + load_cnt_t'(1);
      end
      if (i_load_here) begin
        here_total_r <= here_total_r + load_cnt_t'(1);
      end
      if (issue && i_step.first && last_row) begin
        load_open_r <= 1'b0;
      end else if (tile_pop && head_loaded_r && !discard_r) begin
        load_open_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_start) begin
      head_base_r <= jobs_rows_r;
      load_buf_r  <= next_buf_r;
      load_rows_r <= i_tile.rows;
      load_addr_r <= i_tile.addr;
    end
    if (tile_pop) begin
      open_base_r <= head_base_r;
    end
  end

  always_comb begin
    o_load.start     = load_start_r;
    o_load.buf_sel   = load_buf_r;
    o_load.addr      = load_addr_r;
    o_load.rows      = load_rows_r;
    o_load.free_rows = {free_rows_r[1], free_rows_r[0]};
  end

  // ==========================================================================
  // Operand register
  // ==========================================================================
  // MXFP8 rows arrive as their integers n, and MXFP4 elements are widened
  // here as MXINT4 elements are
  elem_t [BLOCK-1:0] row_elem;

  always_comb begin
    for (int e = 0; e < BLOCK; e++) begin
      logic [ELEM4_W-1:0] code;
      code = i_row_word[int'(row_r[0])*BLOCK*ELEM4_W+e*ELEM4_W+:ELEM4_W];
      if (i_step.strm_fmt == FMT_MXINT4) begin
        row_elem[e] = i_step.strm_fp ? e2m1_units(code) : elem_t'(elem4_t'(code));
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
      operand_r.lanes      <= i_step.stat_rows;
      operand_r.buf_sel    <= row_buf;
      operand_r.row        <= row_r;
      operand_r.first      <= i_step.first;
      operand_r.last       <= i_step.last;
      operand_r.close      <= row_close;
      operand_r.desc_valid <= start && i_step.first;
      operand_r.desc       <= i_step.desc;
      if (close_now) begin
        operand_r.desc.last_tile <= 1'b1;
      end
      operand_r.exp  <= op_exp_t'(bexp_t'(i_exp_word[int'(row_r)*EXP_W+:EXP_W])) +
                        op_exp_t'(i_row_adjust);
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

  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_rows_r[0] <= row_cnt_t'(BLOCK) && free_rows_r[1] <= row_cnt_t'(BLOCK));

  // Pulses come only for a tile whose final row has gone out, and never
  // together with the final row of the next tile of the buffer
  for (genvar b = 0; b < ACC_BUFS; b++) begin : g_free
    a_free_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_free[b] |-> free_rows_r[b] < row_cnt_t'(BLOCK));

    a_done_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_done[b] |-> i_row_free[b]);

    a_final_row_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && tile_end && !discard_r && row_buf == BUF_SEL_W'(b) |->
        !i_row_free[b] && !i_buf_done[b] && free_rows_r[b] == row_cnt_t'(BLOCK));
  end

  a_first_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && i_step.first && !discard_r |-> row_cnt_t'(row_r) < free_rows_r[row_buf]);

  a_later_step_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !i_step.first && !discard_r |->
      tile_open_r && free_rows_r[tile_buf_r] == row_cnt_t'(BLOCK));

  a_close_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && (close_now || row_close) |-> !forced_r);

  a_close_in_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && row_close |-> tile_open_r || tile_start);

  a_discard_whole_tiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(discard_r) |-> row_r == '0);

  a_step_in_open_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !tile_start && !discard_r |-> tile_open_r);

  a_tile_matches_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tile_pop |-> i_tile_valid && i_tile.preload == i_step.desc.preload &&
                 (!i_tile.preload || i_tile.rows == i_step.strm_rows));

  a_load_row_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_row |-> rows_pending);

  a_load_rows_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $signed(jobs_rows_r - loaded_total_r) >= 0 &&
    $signed(jobs_rows_r - loaded_total_r) <= $signed(load_cnt_t'(2 * BLOCK)));

  a_load_here_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $signed(jobs_rows_r - here_total_r) >= 0 && $signed(here_total_r - loaded_total_r) >= 0);

  a_preload_rows_here :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && i_step.first && i_step.desc.preload && !discard_r |->
      $signed(here_total_r - load_base) > $signed(load_cnt_t'(row_r)));

  a_wait_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_wait_r < wait_t'(ACC_RMW_LATENCY));

  // Twice an E2M1 element lies within -12 to 12
  for (genvar e = 0; e < BLOCK; e++) begin : g_fp4
    a_fp4_elem :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && i_step.strm_fp && i_step.strm_fmt == FMT_MXINT4 |->
        row_elem[e] >= -elem_t'(12) && row_elem[e] <= elem_t'(12));
  end

  a_adjust_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> i_row_adjust >= -exp_adj_t'(15) && i_row_adjust <= exp_adj_t'(2) &&
              (i_step.strm_fp || i_row_adjust == '0) &&
              (!i_step.strm_fp || i_step.strm_fmt == FMT_MXINT8 || i_row_adjust == E2M1_ADJUST));

`ifndef SYNTHESIS
  // Shadow state of the check below, not part of the design
  logic [3:0] tile_fmt_r;

  always_ff @(posedge i_clk) begin
    if (issue && tile_start) begin
      tile_fmt_r <= {i_step.stat_fp, i_step.stat_fmt, i_step.strm_fp, i_step.strm_fmt};
    end
  end

  // The K steps of a tile keep the operand formats of its first step
  a_fmt_in_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !tile_start && tile_open_r |->
      tile_fmt_r == {i_step.stat_fp, i_step.stat_fmt, i_step.strm_fp, i_step.strm_fmt});
`endif

endmodule
