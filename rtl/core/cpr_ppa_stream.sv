// ============================================================================
// cpr_ppa_stream.sv  Operand word queue with multi-word pop
// ============================================================================
module cpr_ppa_stream #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 8,
  parameter int unsigned POP   = 2,

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
  localparam int unsigned POP_W   = $clog2(POP + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  // There is no push ready. The producer reserves room before it reads.
  input logic             i_push,
  input logic [WIDTH-1:0] i_push_data,

  input  logic [  POP_W-1:0] i_pop_count,
  output logic [  WIDTH-1:0] o_head      [POP],
  output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ptr_t ptr_add(ptr_t ptr, int unsigned step);
    logic [PTR_W:0] sum;
    sum = (PTR_W + 1)'(ptr) + (PTR_W + 1)'(step);
    return (sum >= (PTR_W + 1)'(DEPTH)) ? ptr_t'(sum - (PTR_W + 1)'(DEPTH)) : ptr_t'(sum);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [WIDTH-1:0] mem_r   [DEPTH];
  ptr_t             wr_ptr_r;
  ptr_t             rd_ptr_r;
  count_t           count_r;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= ptr_add(wr_ptr_r, 1);
      end
      rd_ptr_r <= ptr_add(rd_ptr_r, int'(i_pop_count));
      count_r  <= count_r + count_t'(i_push) - count_t'(i_pop_count);
    end
  end

  for (genvar k = 0; k < POP; k++) begin : g_head
    ptr_t head_ptr;
    assign head_ptr  = ptr_add(rd_ptr_r, k);
    // The pointer stays below DEPTH. The guard keeps the read in range for
    // depths that are not a power of two.
    assign o_head[k] = (int'(head_ptr) < DEPTH) ? mem_r[head_ptr] : '0;
  end

  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_push |-> count_r < count_t'(DEPTH) || i_pop_count != '0);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    COUNT_W'(i_pop_count) <= count_r);

endmodule
