// ============================================================================
// tb_fifo_case.sv  Random check of cpr_fifo at one depth
// ============================================================================
module tb_fifo_case #(
  parameter int WIDTH  = 16,
  parameter int DEPTH  = 2,
  parameter int CYCLES = 5000
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_errors,
  output int   o_checks
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef logic [WIDTH-1:0] data_t;

  logic                rst_n;
  logic                flush;
  logic                push_valid;
  logic                push_ready;
  data_t               push_data;
  logic                pop_valid;
  logic                pop_ready;
  data_t               pop_data;
  logic  [COUNT_W-1:0] count;

  cpr_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_flush     (flush),
    .i_push_valid(push_valid),
    .o_push_ready(push_ready),
    .i_push_data (push_data),
    .o_pop_valid (pop_valid),
    .i_pop_ready (pop_ready),
    .o_pop_data  (pop_data),
    .o_count     (count)
  );

  // ==========================================================================
  // Model and checks
  // ==========================================================================
  data_t model_q  [$];
  bit    rst_prev;
  int    cycle;
  int    push_pct;

  task automatic check(bit ok, string msg);
    if (!ok) begin
      o_errors++;
      $error("fifo depth %0d, cycle %0d: %s", DEPTH, cycle, msg);
    end
  endtask

  // The model is sequential code in one clocked process
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      check(push_ready === (rst_prev && model_q.size() < DEPTH), "push_ready");
      check(pop_valid === (model_q.size() != 0), "pop_valid");
      check(int'(count) == model_q.size(), "count");
      if (pop_valid && pop_ready) begin
        o_checks++;
        check(pop_data === model_q[0], $sformatf("data %h, expected %h", pop_data, model_q[0]));
      end
      if (flush) begin
        model_q.delete();
      end else begin
        if (pop_valid && pop_ready) void'(model_q.pop_front());
        if (push_valid && push_ready) model_q.push_back(push_data);
      end
    end
    rst_prev <= rst_n;

    // Phases of mostly pushing and mostly popping fill and empty the FIFO
    if (cycle % 200 == 0) push_pct = $urandom_range(90, 10);
    rst_n     <= !(cycle < 3 || (cycle > CYCLES / 2 && cycle < CYCLES / 2 + 3));
    flush     <= ($urandom_range(199, 0) == 0);
    pop_ready <= ($urandom_range(99, 0) >= push_pct);
    if (!push_valid || push_ready) begin
      push_valid <= ($urandom_range(99, 0) < push_pct);
      push_data  <= data_t'($urandom);
    end
    if (cycle == CYCLES) o_done <= 1'b1;
    cycle <= cycle + 1;
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    cycle      = 0;
    rst_n      = 1'b0;
    rst_prev   = 1'b0;
    flush      = 1'b0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    push_pct   = 50;
    o_done     = 1'b0;
    o_errors   = 0;
    o_checks   = 0;
  end

endmodule
