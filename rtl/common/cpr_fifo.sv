// ============================================================================
// cpr_fifo.sv  Small flop FIFO with valid/ready
// ============================================================================
module cpr_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 2,

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  input  logic             i_push_valid,
  output logic             o_push_ready,
  input  logic [WIDTH-1:0] i_push_data,

  output logic             o_pop_valid,
  input  logic             i_pop_ready,
  output logic [WIDTH-1:0] o_pop_data,

  output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [WIDTH-1:0] mem_r[DEPTH];

  ptr_t   wr_ptr_r;
  ptr_t   rd_ptr_r;
  count_t count_r;
  count_t count_nxt;
  logic   push_ready_r;
  logic   pop_valid_r;
  logic   push;
  logic   pop;

  assign push = i_push_valid && push_ready_r;
  assign pop  = i_pop_ready && pop_valid_r;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + ptr_t'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

  // ==========================================================================
  // Pointers and flags
  // ==========================================================================
  // Both flags are registered, so that neither handshake sees a combinational
  // path through the FIFO. A full FIFO accepts again one cycle after a pop.
  // A flush empties the FIFO and also drops a push taken in the same cycle.
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + count_t'(1);
    end else if (pop && !push) begin
      count_nxt = count_r - count_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      push_ready_r <= 1'b0;
      pop_valid_r  <= 1'b0;
    end else if (i_flush) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      push_ready_r <= 1'b1;
      pop_valid_r  <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      count_r      <= count_nxt;
      push_ready_r <= (count_nxt < count_t'(DEPTH));
      pop_valid_r  <= (count_nxt != '0);
    end
  end

  assign o_push_ready = push_ready_r;
  assign o_pop_valid  = pop_valid_r;
  assign o_pop_data   = mem_r[rd_ptr_r];
  assign o_count      = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The count can only leave its range when its width allows
  if ((2 ** COUNT_W) - 1 > DEPTH) begin : g_count_range
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(DEPTH));
  end

  a_pop_valid_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid_r == (count_r != '0));

  a_push_ready_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> push_ready_r == (count_r < count_t'(DEPTH)));

  a_ptr_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == count_t'(DEPTH)) |-> wr_ptr_r == rd_ptr_r);

  a_no_x_push_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_push_valid));

  a_no_x_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_pop_ready));

  a_no_x_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_flush));

  // Items held, counted apart from the FIFO's own count
  count_t held_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + count_t'(push) - count_t'(pop);
    end
  end

  a_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == held_q);

  // Tracked item: the next item pushed while none is tracked must leave
  // after exactly the items ahead of it, with its own data
  logic             track_valid_r;
  logic [WIDTH-1:0] track_data_r;
  count_t           track_ahead_r;
  logic             track_pop;

  assign track_pop = track_valid_r && pop && (track_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      track_valid_r <= 1'b0;
    end else if (!track_valid_r && push) begin
      track_valid_r <= 1'b1;
      track_data_r  <= i_push_data;
      track_ahead_r <= count_r - count_t'(pop);
    end else if (track_valid_r && pop) begin
      track_valid_r <= !track_pop;
      track_ahead_r <= track_ahead_r - count_t'(1);
    end
  end

  a_track_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_valid_r |-> track_ahead_r < count_r);

  a_track_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_pop |-> o_pop_data === track_data_r);
`endif

endmodule
