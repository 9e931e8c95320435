// ============================================================================
// fv_fifo.sv  Proof harness of the flop FIFO
// ============================================================================
module fv_fifo #(
  parameter int unsigned WIDTH = 3,
  parameter int unsigned DEPTH = 2
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_flush,
  input logic             i_push_valid,
  input logic [WIDTH-1:0] i_push_data,
  input logic             i_pop_ready,
  input logic             i_track
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [COUNT_W-1:0] count_t;

  logic             push_ready;
  logic             pop_valid;
  logic [WIDTH-1:0] pop_data;
  count_t           count;

  cpr_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_push_valid(i_push_valid),
    .o_push_ready(push_ready),
    .i_push_data (i_push_data),
    .o_pop_valid (pop_valid),
    .i_pop_ready (i_pop_ready),
    .o_pop_data  (pop_data),
    .o_count     (count)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is asserted in the first cycle and free after it
  logic started_r = 1'b0;
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    checking_r <= started_r && i_rst_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // Items held
  // ==========================================================================
  logic push;
  logic pop;

  assign push = i_push_valid && push_ready;
  assign pop  = i_pop_ready && pop_valid;

  // One wider than the FIFO count, so that an overflow shows
  logic [COUNT_W:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (COUNT_W + 1)'(push) - (COUNT_W + 1)'(pop);
    end
  end

  // ==========================================================================
  // Tracked item
  // ==========================================================================
  // The item pushed in a cycle with i_track high, while none is tracked,
  // must leave after exactly the items ahead of it, with its own data.
  logic             track_valid_r;
  logic [WIDTH-1:0] track_data_r;
  logic [COUNT_W:0] track_ahead_r;
  logic             track_pop;

  assign track_pop = track_valid_r && pop && (track_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      track_valid_r <= 1'b0;
    end else if (!track_valid_r && push && i_track) begin
      track_valid_r <= 1'b1;
      track_data_r  <= i_push_data;
      track_ahead_r <= held_r - (COUNT_W + 1)'(pop);
    end else if (track_valid_r && pop) begin
      track_valid_r <= !track_pop;
      track_ahead_r <= track_ahead_r - (COUNT_W + 1)'(1);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (checking_r && i_rst_n) begin
      // No overflow or underflow, and the count shown is the count held
      assert (held_r <= (COUNT_W + 1)'(DEPTH));
      assert (!pop_valid || held_r != '0);
      assert (!push_ready || held_r < (COUNT_W + 1)'(DEPTH));
      assert ((COUNT_W + 1)'(count) == held_r);

      // Nothing held goes unseen, and room is offered again after a pop
      assert (pop_valid == (held_r != '0));
      assert (push_ready == (held_r < (COUNT_W + 1)'(DEPTH)));

      // Order, nothing lost and nothing duplicated
      assert (!track_valid_r || track_ahead_r < held_r);
      assert (!track_pop || pop_data == track_data_r);
    end
  end

endmodule
