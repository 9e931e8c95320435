// ============================================================================
// cpr_ppa_wrq.sv  PPA write queue with multi-word push
// ============================================================================
module cpr_ppa_wrq
  import cpr_pkg::*;
#(
  parameter int unsigned DEPTH = 6,
  parameter int unsigned PUSH  = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic   [$clog2(PUSH+1)-1:0] i_push_count,
  input gaddr_t [          PUSH-1:0] i_push_addr,
  input word_t  [          PUSH-1:0] i_push_data,

  output gb_wr_req_t o_req,
  input  logic       i_ready,

  output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PCNT_W = $clog2(PUSH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    gaddr_t addr;
    word_t  data;
  } entry_t;

  function automatic ptr_t ptr_add(ptr_t ptr, logic [PCNT_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = (PTR_W + 1)'(ptr) + (PTR_W + 1)'(step);
    return (sum >= (PTR_W + 1)'(DEPTH)) ? ptr_t'(sum - (PTR_W + 1)'(DEPTH)) : ptr_t'(sum);
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================
  // There is no push ready. The producer reserves room before it pushes, and
  // the words of one push enter in index order.
  entry_t mem_r    [DEPTH];
  ptr_t   wr_ptr_r;
  ptr_t   rd_ptr_r;
  count_t count_r;
  logic   pop;

  assign pop = (count_r != '0) && i_ready;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PUSH; k++) begin
      if (PCNT_W'(k) < i_push_count) begin
        mem_r[ptr_add(wr_ptr_r, PCNT_W'(k))] <= '{addr: i_push_addr[k], data: i_push_data[k]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= ptr_add(wr_ptr_r, i_push_count);
      if (pop) begin
        rd_ptr_r <= ptr_add(rd_ptr_r, PCNT_W'(1));
      end
      count_r <= count_r + count_t'(i_push_count) - count_t'(pop);
    end
  end

  assign o_req   = '{valid: count_r != '0, addr: mem_r[rd_ptr_r].addr, data: mem_r[rd_ptr_r].data};
  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (COUNT_W + 1)'(count_r) + (COUNT_W + 1)'(i_push_count) <= (COUNT_W + 1)'(DEPTH));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(DEPTH));

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_push_count));

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req.valid && !i_ready |=> o_req.valid && $stable(
      o_req
  ));

endmodule
