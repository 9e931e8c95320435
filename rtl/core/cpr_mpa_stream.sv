// ============================================================================
// cpr_mpa_stream.sv  Streamed operand row and exponent FIFOs
// ============================================================================
module cpr_mpa_stream
  import cpr_pkg::*;
  import cpr_mpa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Fetched streamed words, in stream order
  input  logic       [FETCH_WORDS-1:0] i_wr_valid,
  input  fetch_tag_t [FETCH_WORDS-1:0] i_wr_tag,
  input  word_t      [FETCH_WORDS-1:0] i_wr_data,
  input  exp_adj_t   [FETCH_WORDS-1:0] i_wr_adjust,
  output logic       [FETCH_WORDS-1:0] o_row_space,
  output logic                         o_exp_space,

  // Row words
  output logic     o_row_valid,
  output word_t    o_row_word,
  output exp_adj_t o_row_adjust,
  input  logic     i_row_pop,

  // Exponent words
  output logic  o_exp_valid,
  output word_t o_exp_word,
  input  logic  i_exp_pop
);

  localparam int unsigned ROW_PTR_W = $clog2(ROW_FIFO_DEPTH);
  localparam int unsigned ROW_CNT_W = $clog2(ROW_FIFO_DEPTH + 1);
  localparam int unsigned EXP_PTR_W = $clog2(EXP_FIFO_DEPTH);
  localparam int unsigned EXP_CNT_W = $clog2(EXP_FIFO_DEPTH + 1);
  localparam int unsigned PUSH_W = $clog2(FETCH_WORDS + 1);

  typedef logic [ROW_PTR_W-1:0] row_ptr_t;
  typedef logic [ROW_CNT_W-1:0] row_count_t;
  typedef logic [EXP_PTR_W-1:0] exp_ptr_t;
  typedef logic [EXP_CNT_W-1:0] exp_count_t;
  typedef logic [PUSH_W-1:0] push_cnt_t;

  // ==========================================================================
  // Push decode
  // ==========================================================================
  logic [FETCH_WORDS-1:0] is_row;
  logic [FETCH_WORDS-1:0] is_exp;

  for (genvar w = 0; w < FETCH_WORDS; w++) begin : g_kind
    assign is_row[w] = i_wr_valid[w] && (i_wr_tag[w].index != '0);
    assign is_exp[w] = i_wr_valid[w] && (i_wr_tag[w].index == '0);
  end

  // ==========================================================================
  // Row FIFO, two pushes and one pop a cycle
  // ==========================================================================
  word_t      row_mem_r    [ROW_FIFO_DEPTH];
  exp_adj_t   row_adjust_r [ROW_FIFO_DEPTH];
  row_ptr_t   row_wr_r;
  row_ptr_t   row_rd_r;
  row_count_t row_cnt_r;
  push_cnt_t  row_push_cnt;

  assign row_push_cnt = {1'b0, is_row[0]} + {1'b0, is_row[1]};

  always_ff @(posedge i_clk) begin
    if (is_row[0]) begin
      row_mem_r[row_wr_r]    <= i_wr_data[0];
      row_adjust_r[row_wr_r] <= i_wr_adjust[0];
    end
    if (is_row[1]) begin
      row_mem_r[row_wr_r+row_ptr_t'(is_row[0])]    <= i_wr_data[1];
      row_adjust_r[row_wr_r+row_ptr_t'(is_row[0])] <= i_wr_adjust[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_wr_r  <= '0;
      row_rd_r  <= '0;
      row_cnt_r <= '0;
    end else begin
      row_wr_r  <= row_wr_r + row_ptr_t'(row_push_cnt);
      row_rd_r  <= row_rd_r + row_ptr_t'(i_row_pop);
      row_cnt_r <= row_cnt_r + row_count_t'(row_push_cnt) - row_count_t'(i_row_pop);
    end
  end

  assign o_row_valid    = (row_cnt_r != '0);
  assign o_row_word     = row_mem_r[row_rd_r];
  assign o_row_adjust   = row_adjust_r[row_rd_r];
  assign o_row_space[0] = (row_cnt_r < row_count_t'(ROW_FIFO_DEPTH));
  assign o_row_space[1] = (row_cnt_r < row_count_t'(ROW_FIFO_DEPTH - 1));

  // ==========================================================================
  // Exponent FIFO
  // ==========================================================================
  word_t      exp_mem_r [EXP_FIFO_DEPTH];
  exp_ptr_t   exp_wr_r;
  exp_ptr_t   exp_rd_r;
  exp_count_t exp_cnt_r;
  logic       exp_push;

  assign exp_push = |is_exp;

  always_ff @(posedge i_clk) begin
    if (exp_push) begin
      exp_mem_r[exp_wr_r] <= is_exp[0] ? i_wr_data[0] : i_wr_data[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_wr_r  <= '0;
      exp_rd_r  <= '0;
      exp_cnt_r <= '0;
    end else begin
      exp_wr_r  <= exp_wr_r + exp_ptr_t'(exp_push);
      exp_rd_r  <= exp_rd_r + exp_ptr_t'(i_exp_pop);
      exp_cnt_r <= exp_cnt_r + exp_count_t'(exp_push) - exp_count_t'(i_exp_pop);
    end
  end

  assign o_exp_valid = (exp_cnt_r != '0);
  assign o_exp_word  = exp_mem_r[exp_rd_r];
  assign o_exp_space = (exp_cnt_r < exp_count_t'(EXP_FIFO_DEPTH));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_row_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (row_push_cnt == push_cnt_t'(2) |-> o_row_space[1]) and
    (row_push_cnt == push_cnt_t'(1) |-> o_row_space[0]));

  a_row_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_pop |-> o_row_valid);

  a_row_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_cnt_r <= row_count_t'(ROW_FIFO_DEPTH));

  a_exp_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&is_exp));

  a_exp_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exp_push |-> o_exp_space);

  a_exp_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_exp_pop |-> o_exp_valid);

  a_exp_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exp_cnt_r <= exp_count_t'(EXP_FIFO_DEPTH));

endmodule
