// ============================================================================
// cpr_tmu.sv  Tensor unit: tile row copy, zero fill and V append
// ============================================================================
module cpr_tmu
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_tmu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Commands
  input  logic       i_issue_valid,
  input  tmu_issue_t i_issue,
  output logic       o_issue_ready,

  // gbuf read port
  output gb_rd_req_t o_gb_rd_req,
  input  logic       i_gb_rd_ready,
  input  gb_rd_rsp_t i_gb_rd_rsp,

  // gbuf write port
  output gb_wr_req_t o_gb_wr_req,
  input  logic       i_gb_wr_ready,
  input  logic       i_gb_wr_done,

  // Tag events
  output tag_event_t o_release,
  output tag_event_t o_complete,

  input logic i_abort,

  output logic o_busy,
  output logic o_stall
);

  // A read holds its data credit for six cycles (gbuf queue, three cycles
  // of read latency, data queue, counter) and a word its output place for
  // six (requantizer, output queue, counter), so six of each give one word
  // a cycle without competition on the banks.
  // verilog_format: off
  localparam int unsigned OP_DEPTH     = 8;
  localparam int unsigned DATA_DEPTH   = 6;
  localparam int unsigned OUT_DEPTH    = 6;
  localparam int unsigned RETIRE_DEPTH = 4;
  localparam int unsigned NUM_TRACK    = 8;
  // verilog_format: on

  localparam int unsigned RD_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned PEND_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned DONE_W = $clog2(RETIRE_DEPTH + 2);

  typedef logic [RD_CNT_W-1:0] rd_count_t;
  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [DONE_W-1:0] done_t;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic      rd_credit;
  logic      op_push;
  tmu_op_t   op_in;
  logic      op_ready;
  logic      move_done;
  logic      seq_busy;

  cpr_tmu_seq #(
    .NUM_TRACK(NUM_TRACK)
  ) u_seq (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue_valid(i_issue_valid),
    .i_issue      (i_issue),
    .o_issue_ready(o_issue_ready),
    .i_abort      (i_abort),
    .o_rd_req     (o_gb_rd_req),
    .i_rd_ready   (i_gb_rd_ready),
    .i_rd_credit  (rd_credit),
    .o_op_valid   (op_push),
    .o_op         (op_in),
    .i_op_ready   (op_ready),
    .i_move_done  (move_done),
    .o_busy       (seq_busy)
  );

  // ==========================================================================
  // Operation and read data queues
  // ==========================================================================
  // Read data cannot be held back, so a read is issued only while the data
  // queue has room for every read in flight.
  logic      op_valid;
  tmu_op_t   op_head;
  logic      data_valid;
  word_t     data_head;
  logic      data_ready;
  logic      pop;
  logic      pop_out;
  rd_count_t rd_out_r;
  pend_t     pend_r;

  /* verilator lint_off PINCONNECTEMPTY */
  cpr_fifo #(
    .WIDTH($bits(tmu_op_t)),
    .DEPTH(OP_DEPTH)
  ) u_op_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(op_push),
    .o_push_ready(op_ready),
    .i_push_data (op_in),
    .o_pop_valid (op_valid),
    .i_pop_ready (pop),
    .o_pop_data  (op_head),
    .o_count     ()
  );

  cpr_fifo #(
    .WIDTH(WORD_W),
    .DEPTH(DATA_DEPTH)
  ) u_data_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(i_gb_rd_rsp.valid),
    .o_push_ready(data_ready),
    .i_push_data (i_gb_rd_rsp.data),
    .o_pop_valid (data_valid),
    .i_pop_ready (pop && op_head.rd),
    .o_pop_data  (data_head),
    .o_count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rd_credit = rd_out_r != rd_count_t'(DATA_DEPTH);

  // An operation that leaves a word or a marker enters the pipeline only
  // when the output queue has a place reserved for it
  assign pop_out = op_head.wr || op_head.move_end || op_head.cmd_last;
  assign pop = op_valid && (!op_head.rd || data_valid) &&
               (!pop_out || pend_r != pend_t'(OUT_DEPTH));

  // ==========================================================================
  // Requantizer
  // ==========================================================================
  logic      out_push;
  tmu_out_t  out_in;
  logic      rmw_busy;

  cpr_tmu_rmw u_rmw (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(pop),
    .i_op   (op_head),
    .i_data (data_head),
    .o_valid(out_push),
    .o_out  (out_in),
    .o_busy (rmw_busy)
  );

  // ==========================================================================
  // Output queue and write port
  // ==========================================================================
  logic        out_valid;
  tmu_out_t    out_head;
  logic        out_pop;
  logic        ret_ready;
  logic        ret_valid;
  tmu_retire_t ret_head;
  logic        ret_pop;
  done_t       done_r;
  logic        done_avail;

  /* verilator lint_off PINCONNECTEMPTY */
  cpr_fifo #(
    .WIDTH($bits(tmu_out_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(out_push),
    .o_push_ready(),
    .i_push_data (out_in),
    .o_pop_valid (out_valid),
    .i_pop_ready (out_pop),
    .o_pop_data  (out_head),
    .o_count     ()
  );

  cpr_fifo #(
    .WIDTH($bits(tmu_retire_t)),
    .DEPTH(RETIRE_DEPTH)
  ) u_retire_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(out_pop),
    .o_push_ready(ret_ready),
    .i_push_data ({out_head.wr, out_head.move_end, out_head.cmd_last, out_head.tag}),
    .o_pop_valid (ret_valid),
    .i_pop_ready (ret_pop),
    .o_pop_data  (ret_head),
    .o_count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_gb_wr_req.valid = out_valid && out_head.wr && ret_ready;
  assign o_gb_wr_req.addr  = out_head.addr;
  assign o_gb_wr_req.data  = out_head.data;
  assign out_pop = out_valid && ret_ready && (!out_head.wr || i_gb_wr_ready);

  // ==========================================================================
  // Retire
  // ==========================================================================
  // Writes are performed in port order. A marker retires once every write
  // ahead of it has been performed, and write completions that arrive
  // while a marker is at the head are counted for the writes behind it.
  assign done_avail = (done_r != '0) || i_gb_wr_done;
  assign ret_pop    = ret_valid && (!ret_head.wr || done_avail);
  assign move_done  = ret_pop && ret_head.move_end;

  tag_event_t event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r   <= '0;
      rd_out_r <= '0;
      pend_r   <= '0;
      event_r  <= '0;
    end else begin
      done_r <= done_r + done_t'(i_gb_wr_done) - done_t'(ret_pop && ret_head.wr);
      rd_out_r <= rd_out_r + rd_count_t'(o_gb_rd_req.valid && i_gb_rd_ready) -
                  rd_count_t'(pop && op_head.rd);
      pend_r <= pend_r + pend_t'(pop && pop_out) - pend_t'(out_pop);
      event_r.valid <= ret_pop && ret_head.cmd_last;
      event_r.tag   <= ret_head.tag;
    end
  end

  assign o_release  = event_r;
  assign o_complete = event_r;

  // ==========================================================================
  // Activity
  // ==========================================================================
  assign o_busy  = seq_busy || op_valid || rmw_busy || out_valid || ret_valid ||
                   (rd_out_r != '0) || event_r.valid;
  assign o_stall = (o_gb_rd_req.valid && !i_gb_rd_ready) ||
                   (o_gb_wr_req.valid && !i_gb_wr_ready);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gb_rd_rsp.valid |-> data_ready);

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_push |-> pend_r != '0);

  a_pend_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r <= pend_t'(OUT_DEPTH));

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_out_r <= rd_count_t'(DATA_DEPTH));

  a_no_spurious_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gb_rd_rsp.valid |-> rd_out_r != '0);

  a_done_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gb_wr_done |-> ret_valid);

  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_wr_req.valid && !i_gb_wr_ready |=> o_gb_wr_req.valid && $stable(
    {o_gb_wr_req.addr, o_gb_wr_req.data}
  ));

  a_issue_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid && !o_issue_ready && !i_abort |=> i_issue_valid && $stable(i_issue));

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_complete.valid |-> !$isunknown(o_complete.tag));

  a_wr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_wr_req.valid |-> !$isunknown(o_gb_wr_req.addr));

endmodule
