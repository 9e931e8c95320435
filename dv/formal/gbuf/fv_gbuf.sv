// ============================================================================
// fv_gbuf.sv  Proof harness of the gbuf arbitration and returns
// ============================================================================
module fv_gbuf
  import cpr_pkg::*;
(
  input logic                            i_clk,
  input logic                            i_rst_n,
  input gb_rd_req_t [GB_RD_PORTS-1:0]    i_rd_req,
  input gb_wr_req_t [GB_WR_PORTS-1:0]    i_wr_req
);

  localparam int unsigned NUM_PORTS  = GB_WR_PORTS + GB_RD_PORTS;
  localparam int unsigned DEPTH      = 2;
  localparam int unsigned WAIT_BOUND = NUM_PORTS - 1;
  localparam int unsigned WAIT_W     = 5;
  localparam int unsigned FLIGHT_W   = 4;
  localparam int unsigned STALL_W    = 5;

  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [STALL_W-1:0] stall_t;

  logic       [GB_RD_PORTS-1:0] rd_ready;
  gb_rd_rsp_t [GB_RD_PORTS-1:0] rd_rsp;
  logic       [GB_WR_PORTS-1:0] wr_ready;
  logic       [GB_WR_PORTS-1:0] wr_done;

  cpr_gbuf u_dut (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_rd_req  (i_rd_req),
    .o_rd_ready(rd_ready),
    .o_rd_rsp  (rd_rsp),
    .i_wr_req  (i_wr_req),
    .o_wr_ready(wr_ready),
    .o_wr_done (wr_done)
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
  // Port events
  // ==========================================================================
  // Index k: write port k, then read port k - GB_WR_PORTS
  logic [NUM_PORTS-1:0] accept;
  logic [NUM_PORTS-1:0] retire;

  always_comb begin
    for (int w = 0; w < GB_WR_PORTS; w++) begin
      accept[w] = i_wr_req[w].valid && wr_ready[w];
      retire[w] = wr_done[w];
    end
    for (int r = 0; r < GB_RD_PORTS; r++) begin
      accept[GB_WR_PORTS+r] = i_rd_req[r].valid && rd_ready[r];
      retire[GB_WR_PORTS+r] = rd_rsp[r].valid;
    end
  end

  // Requests accepted and not yet returned, and cycles without a return
  // while one is owed
  flight_t [NUM_PORTS-1:0] flight_r;
  stall_t  [NUM_PORTS-1:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      stall_r  <= '0;
    end else begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        flight_r[k] <= flight_r[k] + flight_t'(accept[k]) - flight_t'(retire[k]);
        if (flight_r[k] == '0 || retire[k]) begin
          stall_r[k] <= '0;
        end else if (stall_r[k] != '1) begin
          stall_r[k] <= stall_r[k] + stall_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Queue heads
  // ==========================================================================
  // Cycles each head has waited, counted from the cycle it became the head
  logic [NUM_PORTS-1:0] head_valid;
  logic [NUM_PORTS-1:0] pop;
  wait_t [NUM_PORTS-1:0] wait_r;

  assign head_valid = u_dut.head_valid;
  assign pop        = u_dut.pop;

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

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (started_r && i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        // One access a cycle on each bank, and none left idle with a head
        // waiting for it
        assert ((u_dut.bank_grant[b] & (u_dut.bank_grant[b] - 1'b1)) == '0);
        assert ((u_dut.bank_req[b] == '0) || (u_dut.bank_grant[b] != '0));
      end

      for (int k = 0; k < NUM_PORTS; k++) begin
        // Only a head is granted, and it is the oldest on its bank, with the
        // lower index first among equals
        assert (!pop[k] || head_valid[k]);
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (pop[k] && j != k && head_valid[j] &&
              u_dut.head_bank[j] == u_dut.head_bank[k]) begin
            assert (wait_r[j] < wait_r[k] || (wait_r[j] == wait_r[k] && j > k));
          end
        end

        // Progress: a head is granted within WAIT_BOUND cycles
        assert (!head_valid[k] || pop[k] || wait_r[k] < wait_t'(WAIT_BOUND));

        // Nothing lost or returned twice, and no return waits longer than
        // the grant bound and the latency
        assert (flight_r[k] <= flight_t'((k < GB_WR_PORTS) ? DEPTH + 1 : DEPTH + GB_RD_LATENCY));
        assert (!retire[k] || flight_r[k] != '0);
        assert (stall_r[k] <= stall_t'(WAIT_BOUND + ((k < GB_WR_PORTS) ? 1 : GB_RD_LATENCY)));
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Queue, age and return state in terms of the counters above. These make
  // the properties provable by induction.
  logic [NUM_PORTS-1:0] stage_1;
  logic [NUM_PORTS-1:0] stage_2;
  logic [NUM_PORTS-1:0] stage_3;

  always_comb begin
    for (int w = 0; w < GB_WR_PORTS; w++) begin
      stage_1[w] = u_dut.wr_done_r[w];
      stage_2[w] = 1'b0;
      stage_3[w] = 1'b0;
    end
    for (int r = 0; r < GB_RD_PORTS; r++) begin
      stage_1[GB_WR_PORTS+r] = u_dut.access_valid_r[r];
      stage_2[GB_WR_PORTS+r] = u_dut.data_valid_r[r];
      stage_3[GB_WR_PORTS+r] = u_dut.rsp_valid_r[r];
    end
  end

  // The write pointer of each queue is its count past the read pointer,
  // written for the queue depth of 2
  logic [NUM_PORTS-1:0] ptr_ok;

  for (genvar w = 0; w < GB_WR_PORTS; w++) begin : g_wr_ptr
    assign ptr_ok[w] = u_dut.g_wr_queue[w].wr_ptr_r ==
                       (u_dut.g_wr_queue[w].rd_ptr_r ^ u_dut.head_count[w][0]);
  end

  for (genvar r = 0; r < GB_RD_PORTS; r++) begin : g_rd_ptr
    assign ptr_ok[GB_WR_PORTS+r] = u_dut.g_rd_queue[r].u_queue.wr_ptr_r ==
                                   (u_dut.g_rd_queue[r].u_queue.rd_ptr_r ^
                                    u_dut.head_count[GB_WR_PORTS+r][0]);
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        logic [WAIT_W-1:0] ahead;

        assert (ptr_ok[k]);

        // Every accepted request is in its queue or in the return pipeline
        assert (u_dut.head_count[k] <= DEPTH);
        assert (head_valid[k] == (u_dut.head_count[k] != '0));
        assert (flight_r[k] == flight_t'(u_dut.head_count[k]) + flight_t'(stage_1[k]) +
                               flight_t'(stage_2[k]) + flight_t'(stage_3[k]));

        // The age matrix orders the heads by their wait
        ahead = '0;
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (j != k && head_valid[j] && head_valid[k]) begin
            assert (u_dut.older[j][k] == (wait_r[j] > wait_r[k] ||
                                          (wait_r[j] == wait_r[k] && j < k)));
            if (u_dut.older[j][k] && u_dut.head_bank[j] == u_dut.head_bank[k]) begin
              ahead = ahead + wait_t'(1);
            end
          end
        end

        // A head has waited one cycle for each older head of its bank
        // granted since it arrived
        assert (!head_valid[k] || wait_r[k] + ahead <= wait_t'(WAIT_BOUND));

        // The oldest request owed limits the cycles since the last return
        if (stage_3[k]) begin
          assert (stall_r[k] <= stall_t'(WAIT_BOUND + 3));
        end else if (stage_2[k]) begin
          assert (stall_r[k] <= stall_t'(WAIT_BOUND + 2));
        end else if (stage_1[k]) begin
          assert (stall_r[k] <= stall_t'(WAIT_BOUND + 1));
        end else if (head_valid[k]) begin
          assert (stall_r[k] <= stall_t'(wait_r[k]));
        end
      end
    end
  end

endmodule
