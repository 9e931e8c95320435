// ============================================================================
// cpr_gbuf.sv  Banked global buffer with aging arbiters
// ============================================================================
module cpr_gbuf
  import cpr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Read ports
  input  gb_rd_req_t [GB_RD_PORTS-1:0] i_rd_req,
  output logic       [GB_RD_PORTS-1:0] o_rd_ready,
  output gb_rd_rsp_t [GB_RD_PORTS-1:0] o_rd_rsp,

  // Write ports
  input  gb_wr_req_t [GB_WR_PORTS-1:0] i_wr_req,
  output logic       [GB_WR_PORTS-1:0] o_wr_ready,
  output logic       [GB_WR_PORTS-1:0] o_wr_done
);

  // verilog_format: off
  localparam int unsigned NUM_WRITERS = GB_WR_PORTS;
  localparam int unsigned NUM_READERS = GB_RD_PORTS;
  localparam int unsigned NUM_PORTS   = NUM_WRITERS + NUM_READERS;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WAIT_BOUND  = NUM_PORTS - 1;
  // verilog_format: on

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ROW_W-1:0] row_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    gaddr_t addr;
    word_t  data;
  } wr_entry_t;

  // The return pipeline below has exactly three stages
  if (GB_RD_LATENCY != 3) begin : g_latency_check
    $error("cpr_gbuf implements a read latency of 3 cycles");
  end

  // ==========================================================================
  // Port queues
  // ==========================================================================
  // Arbitration index k: write port k for k < NUM_WRITERS, then read port
  // k - NUM_WRITERS.
  logic   [NUM_PORTS-1:0] push;
  logic   [NUM_PORTS-1:0] pop;
  logic   [NUM_PORTS-1:0] head_valid;
  gaddr_t [NUM_PORTS-1:0] head_addr;
  count_t [NUM_PORTS-1:0] head_count;

  // Write data of the heads granted in the previous cycle
  word_t [NUM_WRITERS-1:0] grant_wdata;

  // The write queues are two places deep and kept here rather than in
  // cpr_fifo. A granted entry stays in its place through the next cycle,
  // because a full queue takes no push in the grant cycle, so the bank reads
  // the write data from there and needs no hold register.
  if (QUEUE_DEPTH != 2) begin : g_queue_check
    $error("cpr_gbuf keeps write data in a queue of two places");
  end

  for (genvar w = 0; w < NUM_WRITERS; w++) begin : g_wr_queue
    wr_entry_t entry_r[QUEUE_DEPTH];
    logic      wr_ptr_r;
    logic      rd_ptr_r;
    count_t    count_r;
    count_t    count_nxt;
    logic      ready_r;
    logic      valid_r;

    assign push[w]   = i_wr_req[w].valid && ready_r;
    assign count_nxt = count_r + count_t'(push[w]) - count_t'(pop[w]);

    always_ff @(posedge i_clk) begin
      if (push[w]) begin
        entry_r[wr_ptr_r] <= {i_wr_req[w].addr, i_wr_req[w].data};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= 1'b0;
        rd_ptr_r <= 1'b0;
        count_r  <= '0;
        ready_r  <= 1'b0;
        valid_r  <= 1'b0;
      end else begin
        wr_ptr_r <= wr_ptr_r ^ push[w];
        rd_ptr_r <= rd_ptr_r ^ pop[w];
        count_r  <= count_nxt;
        ready_r  <= count_nxt < count_t'(QUEUE_DEPTH);
        valid_r  <= count_nxt != '0;
      end
    end

    assign o_wr_ready[w]  = ready_r;
    assign head_valid[w]  = valid_r;
    assign head_count[w]  = count_r;
    assign head_addr[w]   = entry_r[rd_ptr_r].addr;
    assign grant_wdata[w] = entry_r[!rd_ptr_r].data;

`ifndef SYNTHESIS
    // Shadow of the granted word, not part of the design
    word_t granted_r;
    logic  granted_valid_r;

    always_ff @(posedge i_clk) begin
      granted_r       <= entry_r[rd_ptr_r].data;
      granted_valid_r <= i_rst_n && pop[w];
    end

    a_queue_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(QUEUE_DEPTH));

    // Ready is low in the first cycle after reset, as in cpr_fifo
    a_queue_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!ready_r || count_r < count_t'(QUEUE_DEPTH)) && valid_r == (count_r != '0));

    a_granted_word_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      granted_valid_r |-> grant_wdata[w] === granted_r);
`endif
  end

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_rd_queue
    localparam int unsigned K = NUM_WRITERS + r;

    assign push[K] = i_rd_req[r].valid && o_rd_ready[r];

    cpr_fifo #(
      .WIDTH($bits(gaddr_t)),
      .DEPTH(QUEUE_DEPTH)
    ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_rd_req[r].valid),
      .o_push_ready(o_rd_ready[r]),
      .i_push_data (i_rd_req[r].addr),
      .o_pop_valid (head_valid[K]),
      .i_pop_ready (pop[K]),
      .o_pop_data  (head_addr[K]),
      .o_count     (head_count[K])
    );
  end

  // ==========================================================================
  // Head decode and age
  // ==========================================================================
  bank_t [NUM_PORTS-1:0]                head_bank;
  row_t  [NUM_PORTS-1:0]                head_row;
  logic  [NUM_PORTS-1:0]                arrive;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] older;

  // A new head arrives next cycle when the queue stays non-empty and the
  // current head leaves or there is none.
  always_comb begin
    for (int k = 0; k < NUM_PORTS; k++) begin
      head_bank[k] = gb_bank(head_addr[k]);
      head_row[k]  = gb_row(head_addr[k]);
      arrive[k]    = (push[k] || head_count[k] > count_t'(pop[k])) && (!head_valid[k] || pop[k]);
    end
  end

  cpr_gbuf_age #(
    .NUM_PORTS(NUM_PORTS)
  ) u_age (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_arrive(arrive),
    .o_older (older)
  );

  // ==========================================================================
  // Bank arbiters
  // ==========================================================================
  // Each bank grants the oldest head that targets it, age counting from the
  // cycle the request became the head of its queue, and equal ages go by
  // arbitration index. Only a head that was waiting earlier can beat another
  // on its bank, so no head waits more than WAIT_BOUND cycles. A write and a
  // read of one address take effect in grant order.
  logic  [NUM_BANKS-1:0][NUM_PORTS-1:0] bank_req;
  logic  [NUM_BANKS-1:0][NUM_PORTS-1:0] bank_grant;
  word_t [NUM_BANKS-1:0]                bank_rdata;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar k = 0; k < NUM_PORTS; k++) begin : g_req
      assign bank_req[b][k] = head_valid[k] && (head_bank[k] == bank_t'(b));
    end

    cpr_gbuf_arb #(
      .NUM_PORTS(NUM_PORTS)
    ) u_arb (
      .i_req  (bank_req[b]),
      .i_older(older),
      .o_grant(bank_grant[b])
    );

    cpr_gbuf_bank #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_WRITERS(NUM_WRITERS)
    ) u_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_grant(bank_grant[b]),
      .i_row  (head_row),
      .i_wdata(grant_wdata),
      .o_rdata(bank_rdata[b])
    );
  end

  always_comb begin
    pop = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      pop |= bank_grant[b];
    end
  end

  // ==========================================================================
  // Write completion
  // ==========================================================================
  // The word is written in the cycle after the grant, which is when
  // o_wr_done pulses.
  logic [NUM_WRITERS-1:0] wr_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_done_r <= '0;
    end else begin
      wr_done_r <= pop[NUM_WRITERS-1:0];
    end
  end

  assign o_wr_done = wr_done_r;

  // ==========================================================================
  // Read return
  // ==========================================================================
  // RAM access and return multiplexer take one stage each after the grant,
  // so data reaches o_rd_rsp GB_RD_LATENCY cycles after it.
  logic  [NUM_READERS-1:0] access_valid_r;
  logic  [NUM_READERS-1:0] data_valid_r;
  logic  [NUM_READERS-1:0] rsp_valid_r;
  bank_t [NUM_READERS-1:0] access_bank_r;
  bank_t [NUM_READERS-1:0] data_bank_r;
  word_t [NUM_READERS-1:0] rsp_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_valid_r <= '0;
      data_valid_r   <= '0;
      rsp_valid_r    <= '0;
    end else begin
      access_valid_r <= pop[NUM_PORTS-1:NUM_WRITERS];
      data_valid_r   <= access_valid_r;
      rsp_valid_r    <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_READERS; r++) begin
      access_bank_r[r] <= head_bank[NUM_WRITERS+r];
      data_bank_r[r]   <= access_bank_r[r];
      rsp_data_r[r]    <= bank_rdata[data_bank_r[r]];
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      o_rd_rsp[r].valid = rsp_valid_r[r];
      o_rd_rsp[r].data  = rsp_data_r[r];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  localparam int unsigned WAIT_W     = $clog2(WAIT_BOUND + 2);
  localparam int unsigned RD_FLIGHT  = QUEUE_DEPTH + GB_RD_LATENCY;
  localparam int unsigned WR_FLIGHT  = QUEUE_DEPTH + 1;
  localparam int unsigned FLIGHT_W   = $clog2(RD_FLIGHT + 2);
  localparam int unsigned STALL_W    = $clog2(WAIT_BOUND + GB_RD_LATENCY + 2);
  // verilog_format: on

  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [STALL_W-1:0] stall_t;

  // Cycles each head has waited, which is also its age
  wait_t [NUM_PORTS-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        if (!head_valid[k] || pop[k]) begin
          wait_r[k] <= '0;
        end else if (wait_r[k] != '1) begin
          wait_r[k] <= wait_r[k] + wait_t'(1);
        end
      end
    end
  end

  // A granted head must be at least as old as every other head on its bank,
  // with the lower index winning a tie. This checks the age matrix against
  // the wait counters.
  logic [NUM_PORTS-1:0] age_violation;

  always_comb begin
    age_violation = '0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (pop[k] && j != k && head_valid[j] && head_bank[j] == head_bank[k] &&
            (wait_r[j] > wait_r[k] || (wait_r[j] == wait_r[k] && j < k))) begin
          age_violation[k] = 1'b1;
        end
      end
    end
  end

  // Accepted minus returned, and cycles without a return while owed one
  flight_t [NUM_PORTS-1:0] flight_r;
  stall_t  [NUM_PORTS-1:0] stall_r;
  logic    [NUM_PORTS-1:0] retire;

  assign retire = {rsp_valid_r, wr_done_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      stall_r  <= '0;
    end else begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        flight_r[k] <= flight_r[k] + flight_t'(push[k]) - flight_t'(retire[k]);
        if (flight_r[k] == '0 || retire[k]) begin
          stall_r[k] <= '0;
        end else if (stall_r[k] != '1) begin
          stall_r[k] <= stall_r[k] + stall_t'(1);
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_assert
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_grant[b]));

    a_work_conserving :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) |bank_req[b] |-> |bank_grant[b]);
  end

  for (genvar k = 0; k < NUM_PORTS; k++) begin : g_port_assert
    localparam int unsigned FLIGHT_MAX = (k < NUM_WRITERS) ? WR_FLIGHT : RD_FLIGHT;
    localparam int unsigned LATENCY = (k < NUM_WRITERS) ? 1 : GB_RD_LATENCY;

    a_pop_has_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[k] |-> head_valid[k]);

    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid[k] && !pop[k] |-> wait_r[k] < wait_t'(WAIT_BOUND));

    a_oldest_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !age_violation[k]);

    a_flight_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[k] <= flight_t'(FLIGHT_MAX));

    a_no_spurious_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) retire[k] |-> flight_r[k] != '0);

    a_no_lost_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stall_r[k] <= stall_t'(WAIT_BOUND + LATENCY));
  end

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_rd_assert
    a_no_x_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rd_req[r].valid));

    a_no_x_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_req[r].valid |-> !$isunknown(
        i_rd_req[r].addr
    ));
  end

  for (genvar w = 0; w < NUM_WRITERS; w++) begin : g_wr_assert
    a_no_x_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_wr_req[w].valid));

    a_no_x_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_req[w].valid |-> !$isunknown(
        i_wr_req[w].addr
    ));
  end

`endif

endmodule
