// ============================================================================
// fv_cmd_sync.sv  Proof harness of the sync counters and signal queue
// ============================================================================
module fv_cmd_sync
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_signal_valid,
  input logic [  SYNC_ID_W-1:0] i_signal_id,
  input logic [SYNC_PEER_W-1:0] i_signal_peer,
  input logic [  SYNC_ID_W-1:0] i_wait_id,
  input logic                   i_wait_take,
  input logic                   i_out_ack,
  input logic                   i_in_req,
  input logic [  SYNC_ID_W-1:0] i_in_id,
  input logic                   i_err_ready,
  input logic                   i_wr_valid,
  input logic [  SYNC_ID_W-1:0] i_wr_id,
  input logic [ SYNC_CNT_W-1:0] i_wr_data,
  input logic                   i_track
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned ENTRY_W   = SYNC_ID_W + SYNC_PEER_W;

  typedef logic [SYNC_CNT_W-1:0] count_t;
  typedef logic [2:0] slot_t;

  logic                               signal_ready;
  logic                               wait_ready;
  logic                               out_req;
  logic [              SYNC_ID_W-1:0] out_id;
  logic [            SYNC_PEER_W-1:0] out_peer;
  logic                               in_ack;
  logic                               err_valid;
  err_entry_t                         err_entry;
  logic [NUM_SYNC_IDS*SYNC_CNT_W-1:0] count;
  logic                               out_empty;

  cpr_cmd_sync #(
    .OUT_DEPTH(OUT_DEPTH)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_signal_valid(i_signal_valid),
    .o_signal_ready(signal_ready),
    .i_signal_id   (i_signal_id),
    .i_signal_peer (i_signal_peer),
    .i_wait_id     (i_wait_id),
    .o_wait_ready  (wait_ready),
    .i_wait_take   (i_wait_take),
    .o_out_req     (out_req),
    .o_out_id      (out_id),
    .o_out_peer    (out_peer),
    .i_out_ack     (i_out_ack),
    .i_in_req      (i_in_req),
    .i_in_id       (i_in_id),
    .o_in_ack      (in_ack),
    .o_err_valid   (err_valid),
    .i_err_ready   (i_err_ready),
    .o_err_entry   (err_entry),
    .i_wr_valid    (i_wr_valid),
    .i_wr_id       (i_wr_id),
    .i_wr_data     (i_wr_data),
    .o_count       (count),
    .o_out_empty   (out_empty)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  // SIGNAL is pushed only into a queue with room, and WAIT is taken only
  // when offered
  always_comb begin
    if (i_rst_n) begin
      assume (!i_signal_valid || signal_ready);
      assume (!i_wait_take || wait_ready);
    end
  end

  // ==========================================================================
  // Counters of the specification
  // ==========================================================================
  // A transfer adds one, a WAIT takes one, both in one cycle cancel, a host
  // write replaces the count and a transfer in its cycle adds to the written
  // value. A transfer to a full counter leaves it full and is reported.
  logic   in_take;
  count_t expected_r [NUM_SYNC_IDS];
  logic   pending_r;
  logic   overflow;

  assign in_take = i_in_req && in_ack;

  always_comb begin
    overflow = 1'b0;
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      if (in_take && i_in_id == SYNC_ID_W'(i)) begin
        if (i_wr_valid && i_wr_id == SYNC_ID_W'(i)) begin
          overflow = overflow || (i_wr_data == '1);
        end else if (!(i_wait_take && i_wait_id == SYNC_ID_W'(i))) begin
          overflow = overflow || (expected_r[i] == '1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        expected_r[i] <= '0;
      end
      pending_r <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        logic [SYNC_CNT_W:0] next;
        next = (i_wr_valid && i_wr_id == SYNC_ID_W'(i)) ? {1'b0, i_wr_data} : {1'b0, expected_r[i]};
        if (in_take && i_in_id == SYNC_ID_W'(i)) begin
          next = next + 1'b1;
        end
        if (i_wait_take && i_wait_id == SYNC_ID_W'(i) && !(i_wr_valid && i_wr_id == SYNC_ID_W'(i))) begin
          next = next - 1'b1;
        end
        expected_r[i] <= next[SYNC_CNT_W] ? '1 : next[SYNC_CNT_W-1:0];
      end
      pending_r <= overflow || (pending_r && !i_err_ready);
    end
  end

  // ==========================================================================
  // Tracked signal
  // ==========================================================================
  logic [ENTRY_W-1:0] track_entry_r;
  logic               track_valid_r;
  slot_t              track_ahead_r;
  slot_t              queued_r;
  logic               out_pop;
  logic               track_pop;

  assign out_pop   = out_req && i_out_ack;
  assign track_pop = track_valid_r && out_pop && (track_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r      <= '0;
      track_valid_r <= 1'b0;
    end else begin
      queued_r <= queued_r + slot_t'(i_signal_valid) - slot_t'(out_pop);
      if (!track_valid_r && i_signal_valid && i_track) begin
        track_valid_r <= 1'b1;
        track_entry_r <= {i_signal_id, i_signal_peer};
        track_ahead_r <= queued_r - slot_t'(out_pop);
      end else if (track_valid_r && out_pop) begin
        track_valid_r <= !track_pop;
        track_ahead_r <= track_ahead_r - slot_t'(1);
      end
    end
  end

  // A request waiting for its acknowledge
  logic                     out_wait_r;
  logic [ENTRY_W-1:0]       out_entry_r;

  always_ff @(posedge i_clk) begin
    out_wait_r  <= i_rst_n && out_req && !i_out_ack;
    out_entry_r <= {out_id, out_peer};
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (started_r && i_rst_n) begin
      // No signal lost: every counter follows the rules above
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        assert (count[i*SYNC_CNT_W+:SYNC_CNT_W] == expected_r[i]);
      end

      // A WAIT passes only on a non-zero counter not written in its cycle
      assert (wait_ready == ((expected_r[i_wait_id] != '0) && !(i_wr_valid && i_wr_id == i_wait_id)));

      // Every overflow is reported, the report holds until taken, and no
      // transfer is taken while one waits
      assert (err_valid == pending_r);
      assert (!err_valid || err_entry.cause == ERR_SYNC_OVF);
      assert (in_ack == !pending_r);

      // Outbound signals leave in order, each once, and a request holds its
      // ID and peer until acknowledged
      assert (queued_r <= slot_t'(OUT_DEPTH));
      assert (out_req == (queued_r != '0));
      assert (out_empty == (queued_r == '0));
      assert (!track_valid_r || track_ahead_r < queued_r);
      assert (!track_pop || {out_id, out_peer} == track_entry_r);
      assert (!out_wait_r || (out_req && {out_id, out_peer} == out_entry_r));
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The queue's pointers and the tracked entry's place in its storage, so
  // that the properties are provable by induction
  logic [1:0] rd_ptr;
  logic [1:0] wr_ptr;

  assign rd_ptr = u_dut.u_out_queue.rd_ptr_r;
  assign wr_ptr = u_dut.u_out_queue.wr_ptr_r;

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (u_dut.u_out_queue.count_r == queued_r);
      assert (wr_ptr == rd_ptr + queued_r[1:0]);
      if (track_valid_r) begin
        assert (u_dut.u_out_queue.mem_r[rd_ptr + track_ahead_r[1:0]] == track_entry_r);
      end
    end
  end

endmodule
