// ============================================================================
// cpr_dma_gbwr.sv  gbuf write queue for realigned load words
// ============================================================================
module cpr_dma_gbwr
  import cpr_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic          i_clk,
  input  logic          i_rst_n,

  // Words from the realigner, up to two a cycle
  input  logic          i_word0_valid,
  input  dma_gb_word_t  i_word0,
  input  logic          i_word1_valid,
  input  dma_gb_word_t  i_word1,
  output logic          o_pop,

  // gbuf write port
  output gb_wr_req_t    o_gb_wr_req,
  input  logic          i_gb_wr_ready,
  input  logic          i_gb_wr_done,

  // Words in the RAM
  output logic          o_done,
  output cslot_t        o_done_slot,

  output logic          o_idle,
  output logic          o_stall
);

  localparam int unsigned PTR_W = $clog2(WQ_DEPTH);
  localparam int unsigned FLIGHT_W = $clog2(WR_FLIGHT + 1);

  typedef logic [PTR_W-1:0] ptr_t;

  // ==========================================================================
  // Queue
  // ==========================================================================
  dma_gb_word_t          mem_r [WQ_DEPTH];
  ptr_t                  wr_ptr_r;
  ptr_t                  rd_ptr_r;
  logic [WQ_CNT_W-1:0]   count_r;
  logic [FLIGHT_W-1:0]   flight_r;
  logic [RD_WORDS_W-1:0] push_count;
  logic                  grant;
  logic                  flight_ready;
  logic                  done_valid;
  logic [$clog2(WR_FLIGHT+1)-1:0] done_count;

  assign push_count = RD_WORDS_W'(i_word0_valid) + RD_WORDS_W'(i_word1_valid);
  assign grant      = o_gb_wr_req.valid && i_gb_wr_ready;
  assign o_pop      = grant;

  always_ff @(posedge i_clk) begin
    if (i_word0_valid) begin
      mem_r[wr_ptr_r] <= i_word0;
    end
    if (i_word1_valid) begin
      mem_r[wr_ptr_r+ptr_t'(i_word0_valid)] <= i_word1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      flight_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + ptr_t'(push_count);
      rd_ptr_r <= rd_ptr_r + ptr_t'(grant);
      count_r  <= count_r + WQ_CNT_W'(push_count) - WQ_CNT_W'(grant);
      flight_r <= flight_r + FLIGHT_W'(grant) - FLIGHT_W'(i_gb_wr_done);
    end
  end

  // ==========================================================================
  // Write port
  // ==========================================================================
  // Writes granted but not yet done are capped by the depth of the slot FIFO
  // that maps each done pulse back to its command.
  assign o_gb_wr_req.valid = (count_r != '0) && (flight_r < FLIGHT_W'(WR_FLIGHT));
  assign o_gb_wr_req.addr  = mem_r[rd_ptr_r].addr;
  assign o_gb_wr_req.data  = mem_r[rd_ptr_r].data;

  cpr_fifo #(
    .WIDTH (CSLOT_W),
    .DEPTH (WR_FLIGHT)
  ) u_flight (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (1'b0),
    .i_push_valid (grant),
    .o_push_ready (flight_ready),
    .i_push_data  (mem_r[rd_ptr_r].cslot),
    .o_pop_valid  (done_valid),
    .i_pop_ready  (i_gb_wr_done),
    .o_pop_data   (o_done_slot),
    .o_count      (done_count)
  );

  assign o_done  = i_gb_wr_done;
  assign o_idle  = (count_r == '0) && (flight_r == '0);
  assign o_stall = o_gb_wr_req.valid && !i_gb_wr_ready;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r + WQ_CNT_W'(push_count) <= WQ_CNT_W'(WQ_DEPTH));

  a_flight_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> flight_ready);

  a_done_live : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gb_wr_done |-> done_valid && flight_r != '0);

  a_flight_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_count == flight_r);

  a_req_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_wr_req.valid && !i_gb_wr_ready |=> o_gb_wr_req.valid && $stable(o_gb_wr_req));
  // verilog_format: on

endmodule
