// ============================================================================
// cpr_cmd_sync.sv  Sync counters and outbound signal queue
// ============================================================================
module cpr_cmd_sync
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
#(
  parameter int unsigned OUT_DEPTH = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // SIGNAL and WAIT from the issue stage
  input  logic                   i_signal_valid,
  output logic                   o_signal_ready,
  input  logic [  SYNC_ID_W-1:0] i_signal_id,
  input  logic [SYNC_PEER_W-1:0] i_signal_peer,
  input  logic [  SYNC_ID_W-1:0] i_wait_id,
  output logic                   o_wait_ready,
  input  logic                   i_wait_take,

  // Outbound port
  output logic                   o_out_req,
  output logic [  SYNC_ID_W-1:0] o_out_id,
  output logic [SYNC_PEER_W-1:0] o_out_peer,
  input  logic                   i_out_ack,

  // Inbound port
  input  logic                 i_in_req,
  input  logic [SYNC_ID_W-1:0] i_in_id,
  output logic                 o_in_ack,

  // Overflow report to the error log
  output logic       o_err_valid,
  input  logic       i_err_ready,
  output err_entry_t o_err_entry,

  // Registers
  input  logic                               i_wr_valid,
  input  logic [              SYNC_ID_W-1:0] i_wr_id,
  input  logic [             SYNC_CNT_W-1:0] i_wr_data,
  output logic [NUM_SYNC_IDS*SYNC_CNT_W-1:0] o_count,
  output logic                               o_out_empty
);

  localparam int unsigned ENTRY_W = SYNC_ID_W + SYNC_PEER_W;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [SYNC_CNT_W-1:0] count_t;

  // ==========================================================================
  // Outbound queue
  // ==========================================================================
  logic                   out_valid;
  logic [    ENTRY_W-1:0] out_entry;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   out_pop;

  cpr_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(OUT_DEPTH)
  ) u_out_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(i_signal_valid),
    .o_push_ready(o_signal_ready),
    .i_push_data ({i_signal_id, i_signal_peer}),
    .o_pop_valid (out_valid),
    .i_pop_ready (out_pop),
    .o_pop_data  (out_entry),
    .o_count     (out_count)
  );

  assign out_pop                = out_valid && i_out_ack;
  assign o_out_req              = out_valid;
  assign {o_out_id, o_out_peer} = out_entry;
  assign o_out_empty            = out_count == '0;

  // ==========================================================================
  // Counters
  // ==========================================================================
  count_t count_r[NUM_SYNC_IDS];
  logic   ovf_pending_r;
  logic   in_take;
  logic   overflow;

  // The acknowledge is held low while an overflow waits for the error log, so
  // that a second overflow is never dropped. It is also low in the cycles the
  // block is in reset, which the port gating of the top level does not cover.
  assign o_in_ack = !ovf_pending_r && i_rst_n;
  assign in_take  = i_in_req && o_in_ack;

  // A WAIT reads the registered count and never passes in the cycle its
  // counter is written by the host, which could leave it at zero.
  assign o_wait_ready = (count_r[i_wait_id] != '0) && !(i_wr_valid && i_wr_id == i_wait_id);

  always_comb begin
    overflow = 1'b0;
    if (in_take) begin
      if (i_wr_valid && i_wr_id == i_in_id) begin
        overflow = i_wr_data == '1;
      end else if (!(i_wait_take && i_wait_id == i_in_id)) begin
        overflow = count_r[i_in_id] == '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        count_r[i] <= '0;
      end
      ovf_pending_r <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        logic inc;
        logic dec;
        inc = in_take && (i_in_id == SYNC_ID_W'(i));
        dec = i_wait_take && (i_wait_id == SYNC_ID_W'(i));
        // A full counter keeps its value and the signal is reported
        if (i_wr_valid && i_wr_id == SYNC_ID_W'(i)) begin
          count_r[i] <= (inc && i_wr_data != '1) ? i_wr_data + count_t'(1) : i_wr_data;
        end else if (inc && !dec) begin
          count_r[i] <= (count_r[i] == '1) ? count_r[i] : count_r[i] + count_t'(1);
        end else if (dec && !inc) begin
          count_r[i] <= count_r[i] - count_t'(1);
        end
      end
      if (overflow) begin
        ovf_pending_r <= 1'b1;
      end else if (i_err_ready) begin
        ovf_pending_r <= 1'b0;
      end
    end
  end

  for (genvar i = 0; i < NUM_SYNC_IDS; i++) begin : g_count
    assign o_count[i*SYNC_CNT_W+:SYNC_CNT_W] = count_r[i];
  end

  // The overflow entry carries no ring or command
  assign o_err_valid = ovf_pending_r;
  always_comb begin
    o_err_entry       = '0;
    o_err_entry.cause = ERR_SYNC_OVF;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Outbound: a request holds its ID and peer until acknowledged
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_out_req && !i_out_ack |=> o_out_req && $stable(o_out_id) && $stable(o_out_peer));

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_out_req, i_out_ack}) && (!o_out_req || !$isunknown({o_out_id, o_out_peer})));

  a_signal_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_signal_valid |-> o_signal_ready);

  // Inbound: the ID is known while requested, and the acknowledge is only
  // withdrawn for a pending overflow
  a_in_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(i_in_req) && (!i_in_req || !$isunknown(i_in_id)));

  a_in_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_in_ack |-> ovf_pending_r || !i_rst_n);

  // Counters: a WAIT takes only from a counter that holds a signal
  a_wait_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wait_take |-> count_r[i_wait_id] != '0 && o_wait_ready);

  a_no_x_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(i_wr_valid) && (!i_wr_valid || !$isunknown(i_wr_id)));

  // Error log: the report holds until taken
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid);

  // Counters and overflow report by the rules of the specification. The sum
  // is one bit wider than a counter, so that a full counter stays full.
  count_t count_expected_q[NUM_SYNC_IDS];
  logic   pending_expected_q;
  logic   overflow_expected;

  always_comb begin
    overflow_expected = 1'b0;
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      if (in_take && i_in_id == SYNC_ID_W'(i)) begin
        if (i_wr_valid && i_wr_id == SYNC_ID_W'(i)) begin
          overflow_expected = overflow_expected || (i_wr_data == '1);
        end else if (!(i_wait_take && i_wait_id == SYNC_ID_W'(i))) begin
          overflow_expected = overflow_expected || (count_expected_q[i] == '1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        count_expected_q[i] <= '0;
      end
      pending_expected_q <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        logic written;
        logic [SYNC_CNT_W:0] next;
        written = i_wr_valid && i_wr_id == SYNC_ID_W'(i);
        next = written ? {1'b0, i_wr_data} : {1'b0, count_expected_q[i]};
        next = next + (SYNC_CNT_W + 1)'(in_take && i_in_id == SYNC_ID_W'(i));
        next = next - (SYNC_CNT_W + 1)'(i_wait_take && i_wait_id == SYNC_ID_W'(i) && !written);
        count_expected_q[i] <= next[SYNC_CNT_W] ? '1 : next[SYNC_CNT_W-1:0];
      end
      pending_expected_q <= overflow_expected || (pending_expected_q && !i_err_ready);
    end
  end

  for (genvar i = 0; i < NUM_SYNC_IDS; i++) begin : g_count_sva
    a_count_rules :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[i] == count_expected_q[i]);
  end

  a_wait_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_wait_id, i_wr_valid}) |->
    o_wait_ready == (count_expected_q[i_wait_id] != '0 && !(i_wr_valid && i_wr_id == i_wait_id)));

  a_overflow_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid == pending_expected_q && o_in_ack == (!pending_expected_q && i_rst_n));
`endif

endmodule
