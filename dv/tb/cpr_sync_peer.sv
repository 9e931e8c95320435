// ============================================================================
// cpr_sync_peer.sv  Peer NPU model on the sync ports
// ============================================================================
module cpr_sync_peer #(
  parameter int unsigned ID_W   = 4,
  parameter int unsigned PEER_W = 4
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_dut_rst_n,

  // Signals from the design
  input  logic              i_req,
  input  logic [ID_W-1:0]   i_id,
  input  logic [PEER_W-1:0] i_peer,
  output logic              o_ack,

  // Signals to the design
  output logic              o_req,
  output logic [ID_W-1:0]   o_id,
  input  logic              i_ack
);

  // Testbench variables start from declared values and are then updated by
  // their processes.
  /* verilator lint_off PROCASSINIT */

  localparam int unsigned NUM_IDS = 2 ** ID_W;

  typedef enum int { OP_SIGNAL, OP_WAIT, OP_HOLD } op_e;

  typedef struct {
    op_e         op;
    int unsigned id;
  } op_t;

  // ==========================================================================
  // Program and settings
  // ==========================================================================
  // The peer runs its program once after each of its resets: SIGNAL queues a
  // signal to the design, WAIT takes one signal received from the design on
  // its ID, and HOLD waits until the testbench calls release_hold().
  op_t         steps[$];
  int unsigned own_number   = 0;
  int unsigned ack_max      = 12;
  int unsigned send_max     = 40;
  bit          released     = 1'b0;
  // A paused peer runs no step of its program but still sends and receives
  bit          paused       = 1'b0;

  // State, cleared by the peer's reset
  logic        ack_r        = 1'b0;
  logic        req_r        = 1'b0;
  int unsigned pc           = 0;
  int unsigned count[NUM_IDS];
  int unsigned out_queue[$];
  int unsigned ack_wait     = 0;
  int unsigned send_wait    = 0;

  // Totals over the whole test
  int unsigned received     = 0;
  int unsigned sent         = 0;
  int unsigned errors       = 0;
  int unsigned held_in_reset = 0;

  function automatic void add(input op_e op, input int unsigned id);
    op_t entry;
    entry.op = op;
    entry.id = id;
    steps.push_back(entry);
  endfunction

  function automatic void release_hold();
    released = 1'b1;
  endfunction

  // The peer's host zeroes its counters, as the NPU's host does over APB
  function automatic void clear_counts();
    for (int i = 0; i < NUM_IDS; i++) count[i] = 0;
  endfunction

  // A signal sent ahead of the program in the first cycle out of reset. It
  // survives the peer's reset, so it may be given while the peer is in reset.
  int inject_id = -1;

  function automatic void inject(input int unsigned id);
    inject_id = int'(id);
  endfunction

  function automatic bit done();
    return pc == steps.size() && out_queue.size() == 0 && !req_r;
  endfunction

  function automatic void report(input string msg);
    errors++;
    $error("cpr_sync_peer: %s", msg);
  endfunction

  initial begin
    o_id = '0;
    for (int i = 0; i < NUM_IDS; i++) count[i] = 0;
  end

  assign o_ack = ack_r && i_rst_n;
  assign o_req = req_r && i_rst_n;

  // ==========================================================================
  // Ports
  // ==========================================================================
  // In reset the peer drives neither request nor acknowledge and forgets its
  // counters, its queue and its place in the steps.
  logic              req_q    = 1'b0;
  logic              ack_q    = 1'b0;
  logic [ID_W-1:0]   id_q     = '0;
  logic [PEER_W-1:0] peer_q   = '0;
  logic              dut_rst_q = 1'b0;

  always @(posedge i_clk) begin
    // The design's request holds its ID and peer until acknowledged, unless
    // the design is reset
    if (i_dut_rst_n && dut_rst_q && req_q && !ack_q) begin
      if (!i_req) report("design withdrew a sync request before its acknowledge");
      else if (i_id !== id_q || i_peer !== peer_q) report("design changed a pending sync request");
    end
    req_q     <= i_req;
    ack_q     <= o_ack;
    id_q      <= i_id;
    peer_q    <= i_peer;
    dut_rst_q <= i_dut_rst_n;

    if (!i_rst_n) begin
      ack_r     <= 1'b0;
      req_r     <= 1'b0;
      pc        = 0;
      out_queue.delete();
      for (int i = 0; i < NUM_IDS; i++) count[i] = 0;
      ack_wait  = $urandom_range(ack_max);
      send_wait = $urandom_range(send_max);
      if (i_req) held_in_reset++;
    end else begin
      if (inject_id >= 0 && !req_r) begin
        out_queue.push_front(inject_id);
        inject_id = -1;
      end

      // Inbound, with a random latency before each acknowledge
      if (i_req && ack_r) begin
        if (i_peer != PEER_W'(own_number)) begin
          report($sformatf("signal on ID %0d addressed to peer %0d, this peer is %0d", i_id, i_peer,
                           own_number));
        end
        count[i_id]++;
        received++;
        ack_r    <= 1'b0;
        ack_wait = $urandom_range(ack_max);
      end else if (i_req) begin
        if (ack_wait == 0) ack_r <= 1'b1;
        else ack_wait--;
      end

      // Outbound: a request holds until acknowledged
      if (req_r && i_ack) begin
        void'(out_queue.pop_front());
        sent++;
        req_r     <= 1'b0;
        send_wait = $urandom_range(send_max);
      end else if (!req_r && out_queue.size() != 0) begin
        if (send_wait == 0) begin
          req_r <= 1'b1;
          o_id  <= ID_W'(out_queue[0]);
        end else begin
          send_wait--;
        end
      end

      // Program, one step a cycle
      if (pc < steps.size() && !paused) begin
        case (steps[pc].op)
          OP_SIGNAL: begin
            out_queue.push_back(steps[pc].id);
            pc++;
          end
          OP_WAIT: begin
            if (count[steps[pc].id] != 0) begin
              count[steps[pc].id]--;
              pc++;
            end
          end
          default: begin
            if (released) pc++;
          end
        endcase
      end
    end
  end

  /* verilator lint_on PROCASSINIT */

endmodule
