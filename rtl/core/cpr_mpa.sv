// ============================================================================
// cpr_mpa.sv  Matrix processing array
// ============================================================================
module cpr_mpa
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_mpa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Commands
  input  logic        i_issue_valid,
  input  core_issue_t i_issue,
  output logic        o_issue_ready,
  input  logic        i_abort,

  // Operand read ports
  output gb_rd_req_t [OPA_PORTS-1:0] o_rd_req,
  input  logic       [OPA_PORTS-1:0] i_rd_ready,
  input  gb_rd_rsp_t [OPA_PORTS-1:0] i_rd_rsp,

  // Accumulator
  output mac_row_t                o_row,
  input  logic     [ACC_BUFS-1:0] i_row_free,
  input  logic     [ACC_BUFS-1:0] i_buf_done,
  output acc_load_t               o_load,
  input  logic                    i_load_ready,
  input  logic                    i_load_here,
  input  logic                    i_load_row,

  output logic o_busy,
  output logic o_stall
);

  localparam int unsigned STEP_W = $bits(mpa_step_t);

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic      seq_step_valid;
  mpa_step_t seq_step;
  logic      seq_step_ready;
  logic      seq_busy;
  logic      seq_tile_valid;
  mpa_tile_t seq_tile;
  logic      seq_tile_ready;

  cpr_mpa_seq u_seq (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue_valid(i_issue_valid),
    .i_issue      (i_issue),
    .o_issue_ready(o_issue_ready),
    .i_abort      (i_abort),
    .o_step_valid (seq_step_valid),
    .o_step       (seq_step),
    .i_step_ready (seq_step_ready),
    .o_tile_valid (seq_tile_valid),
    .o_tile       (seq_tile),
    .i_tile_ready (seq_tile_ready),
    .o_busy       (seq_busy)
  );

  // ==========================================================================
  // Step queues to fetch and issue
  // ==========================================================================
  logic                                      walk_push_ready;
  logic                                      walk_valid;
  mpa_step_t                                 walk_step;
  logic                                      walk_ready;
  logic                                      comp_push_ready;
  logic                                      comp_valid;
  mpa_step_t                                 comp_step;
  logic                                      comp_pop;
  logic      [$clog2(WALK_FIFO_DEPTH+1)-1:0] walk_count;
  logic      [$clog2(STEP_FIFO_DEPTH+1)-1:0] comp_count;

  assign seq_step_ready = walk_push_ready && comp_push_ready;

  cpr_fifo #(
    .WIDTH(STEP_W),
    .DEPTH(WALK_FIFO_DEPTH)
  ) u_walk_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(seq_step_valid && comp_push_ready),
    .o_push_ready(walk_push_ready),
    .i_push_data (seq_step),
    .o_pop_valid (walk_valid),
    .i_pop_ready (walk_ready),
    .o_pop_data  (walk_step),
    .o_count     (walk_count)
  );

  cpr_fifo #(
    .WIDTH(STEP_W),
    .DEPTH(STEP_FIFO_DEPTH)
  ) u_comp_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(seq_step_valid && walk_push_ready),
    .o_push_ready(comp_push_ready),
    .i_push_data (seq_step),
    .o_pop_valid (comp_valid),
    .i_pop_ready (comp_pop),
    .o_pop_data  (comp_step),
    .o_count     (comp_count)
  );

  // Tile queue to the issue stage's preload control
  localparam int unsigned TILE_W = $bits(mpa_tile_t);

  logic                                      tile_valid;
  mpa_tile_t                                 tile_head;
  logic                                      tile_pop;
  logic      [$clog2(TILE_FIFO_DEPTH+1)-1:0] tile_count;

  cpr_fifo #(
    .WIDTH(TILE_W),
    .DEPTH(TILE_FIFO_DEPTH)
  ) u_tile_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(seq_tile_valid),
    .o_push_ready(seq_tile_ready),
    .i_push_data (seq_tile),
    .o_pop_valid (tile_valid),
    .i_pop_ready (tile_pop),
    .o_pop_data  (tile_head),
    .o_count     (tile_count)
  );

  // ==========================================================================
  // Operand fetch
  // ==========================================================================
  logic       [FETCH_WORDS-1:0] word_valid;
  word_t      [FETCH_WORDS-1:0] word;
  exp_adj_t   [FETCH_WORDS-1:0] word_adjust;
  fetch_tag_t [FETCH_WORDS-1:0] word_tag;
  logic       [FETCH_WORDS-1:0] word_pop;
  logic                         fetch_busy;

  cpr_mpa_fetch u_fetch (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_step_valid (walk_valid),
    .i_step       (walk_step),
    .o_step_ready (walk_ready),
    .o_rd_req     (o_rd_req),
    .i_rd_ready   (i_rd_ready),
    .i_rd_rsp     (i_rd_rsp),
    .o_word_valid (word_valid),
    .o_word       (word),
    .o_word_adjust(word_adjust),
    .o_word_tag   (word_tag),
    .i_word_pop   (word_pop),
    .o_busy       (fetch_busy)
  );

  // ==========================================================================
  // Word routing
  // ==========================================================================
  // Words leave the return buffer in stream order. The second word goes only
  // behind the first and only where room is left after the first.
  logic                   stat_can_write;
  logic [FETCH_WORDS-1:0] row_space;
  logic                   exp_space;
  logic [FETCH_WORDS-1:0] is_stat;
  logic [FETCH_WORDS-1:0] is_exp;
  logic [FETCH_WORDS-1:0] is_row;
  logic [FETCH_WORDS-1:0] stat_wr;
  logic [FETCH_WORDS-1:0] strm_wr;

  for (genvar w = 0; w < FETCH_WORDS; w++) begin : g_kind
    assign is_stat[w] = !word_tag[w].streamed;
    assign is_exp[w]  = word_tag[w].streamed && (word_tag[w].index == '0);
    assign is_row[w]  = word_tag[w].streamed && (word_tag[w].index != '0);
  end

  always_comb begin
    word_pop[0] = word_valid[0] &&
                  ((is_stat[0] && stat_can_write) || (is_exp[0] && exp_space) ||
                   (is_row[0] && row_space[0]));
    word_pop[1] = word_pop[0] && word_valid[1] &&
                  ((is_stat[1] && stat_can_write && !(is_stat[0] && word_tag[0].tile_end)) ||
                   (is_exp[1] && exp_space && !is_exp[0]) ||
                   (is_row[1] && (is_row[0] ? row_space[1] : row_space[0])));
  end

  assign stat_wr = word_pop & is_stat;
  assign strm_wr = word_pop & ~is_stat;

  // ==========================================================================
  // Stationary buffer
  // ==========================================================================
  mpa_operand_t                        operand;
  logic                                stat_swap;
  logic                                stat_loaded;
  logic                                stat_claim;
  elem_t        [BLOCK-1:0][BLOCK-1:0] stat_elem;
  op_exp_t      [BLOCK-1:0]            stat_exp;

  cpr_mpa_stat u_stat (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr_valid  (stat_wr),
    .i_wr_tag    (word_tag),
    .i_wr_data   (word),
    .i_wr_adjust (word_adjust),
    .o_can_write (stat_can_write),
    .o_loaded    (stat_loaded),
    .i_claim     (stat_claim),
    .i_swap      (stat_swap),
    .i_swap_lanes(operand.lanes),
    .o_elem      (stat_elem),
    .o_exp       (stat_exp)
  );

  // ==========================================================================
  // Streamed operand
  // ==========================================================================
  logic     row_valid;
  word_t    row_word;
  exp_adj_t row_adjust;
  logic     row_pop;
  logic     exp_valid;
  word_t    exp_word;
  logic     exp_pop;

  cpr_mpa_stream u_stream (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr_valid  (strm_wr),
    .i_wr_tag    (word_tag),
    .i_wr_data   (word),
    .i_wr_adjust (word_adjust),
    .o_row_space (row_space),
    .o_exp_space (exp_space),
    .o_row_valid (row_valid),
    .o_row_word  (row_word),
    .o_row_adjust(row_adjust),
    .i_row_pop   (row_pop),
    .o_exp_valid (exp_valid),
    .o_exp_word  (exp_word),
    .i_exp_pop   (exp_pop)
  );

  // ==========================================================================
  // Row issue
  // ==========================================================================
  logic issue_busy;

  cpr_mpa_issue u_issue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_step_valid (comp_valid),
    .i_step       (comp_step),
    .o_step_pop   (comp_pop),
    .i_tile_valid (tile_valid),
    .i_tile       (tile_head),
    .o_tile_pop   (tile_pop),
    .i_seq_idle   (!seq_busy),
    .i_stat_loaded(stat_loaded),
    .o_stat_claim (stat_claim),
    .i_row_valid  (row_valid),
    .i_row_word   (row_word),
    .i_row_adjust (row_adjust),
    .o_row_pop    (row_pop),
    .i_exp_valid  (exp_valid),
    .i_exp_word   (exp_word),
    .o_exp_pop    (exp_pop),
    .i_row_free   (i_row_free),
    .i_buf_done   (i_buf_done),
    .i_abort      (i_abort),
    .o_load       (o_load),
    .i_load_ready (i_load_ready),
    .i_load_here  (i_load_here),
    .i_load_row   (i_load_row),
    .o_operand    (operand),
    .o_stat_swap  (stat_swap),
    .o_stall      (o_stall),
    .o_busy       (issue_busy)
  );

  // ==========================================================================
  // MAC array
  // ==========================================================================
  logic array_busy;

  cpr_mpa_array u_array (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_operand  (operand),
    .i_stat_elem(stat_elem),
    .i_stat_exp (stat_exp),
    .o_row      (o_row),
    .o_busy     (array_busy)
  );

  assign o_busy = seq_busy || walk_valid || comp_valid || tile_valid || fetch_busy || issue_busy ||
                  array_busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Shadow state of the checks below, not part of the design
  localparam int unsigned CMDS_OPEN_MAX = 32;
  localparam int unsigned CHECK_W = 32;
  logic [CHECK_W-1:0] cycle_r;
  logic [CHECK_W-1:0] update_cycle_r[ACC_BUFS] [BLOCK];
  logic               updated_r     [ACC_BUFS] [BLOCK];
  logic [CHECK_W-1:0] cmds_open_r;
  logic               tile_open_r   [ACC_BUFS];
  logic               tile_last_r   [ACC_BUFS];
  logic               final_row;
  logic               row_last_tile;

  assign final_row = o_row.valid && o_row.last &&
                     o_row.row == row_idx_t'(o_row.desc.rows - row_cnt_t'(1));
  assign row_last_tile = o_row.desc_valid ? o_row.desc.last_tile : tile_last_r[o_row.buf_sel];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r     <= '0;
      cmds_open_r <= '0;
      for (int b = 0; b < ACC_BUFS; b++) begin
        tile_open_r[b] <= 1'b0;
        for (int r = 0; r < BLOCK; r++) begin
          updated_r[b][r] <= 1'b0;
        end
      end
    end else begin
      cycle_r <= cycle_r + CHECK_W'(1);
      if (o_row.valid) begin
        updated_r[o_row.buf_sel][o_row.row]      <= 1'b1;
        update_cycle_r[o_row.buf_sel][o_row.row] <= cycle_r;
        if (o_row.desc_valid) begin
          tile_open_r[o_row.buf_sel] <= 1'b1;
          tile_last_r[o_row.buf_sel] <= o_row.desc.last_tile;
        end
        if (final_row) begin
          tile_open_r[o_row.buf_sel] <= 1'b0;
        end
      end
      cmds_open_r <= cmds_open_r + CHECK_W'(i_issue_valid && o_issue_ready)
                   - CHECK_W'(final_row && (row_last_tile || o_row.close));
    end
  end

  a_rmw_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row.valid && updated_r[o_row.buf_sel][o_row.row] |->
      cycle_r - update_cycle_r[o_row.buf_sel][o_row.row] >= CHECK_W'(ACC_RMW_LATENCY));

  a_desc_once_per_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row.valid && o_row.desc_valid |-> !tile_open_r[o_row.buf_sel]);

  a_rows_in_open_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row.valid && !o_row.desc_valid |-> tile_open_r[o_row.buf_sel]);

  // Every command closes with exactly one tile, marked last by its
  // descriptor or closed by an abort
  a_last_tile_per_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    final_row && (row_last_tile || o_row.close) |-> cmds_open_r != '0);

  a_close_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row.valid && o_row.close |-> o_row.last && !row_last_tile);

  a_cmds_open_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmds_open_r <= CHECK_W'(CMDS_OPEN_MAX));

  // The exponent queue holds the word of the tile in the array and that of
  // the next tile, whose stationary tile fills the shadow. The exponent word
  // of the tile after can only follow the next swap, so an exponent word
  // never waits for room.
  a_exp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (word_valid[0] && is_exp[0] |-> exp_space) and
    (word_valid[1] && is_exp[1] && word_pop[0] && !is_exp[0] |-> exp_space));

  a_step_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    CHECK_W'(walk_count) <= CHECK_W'(WALK_FIFO_DEPTH) &&
      CHECK_W'(comp_count) <= CHECK_W'(STEP_FIFO_DEPTH) &&
      CHECK_W'(tile_count) <= CHECK_W'(TILE_FIFO_DEPTH));
`endif

endmodule
