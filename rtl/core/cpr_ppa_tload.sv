// ============================================================================
// cpr_ppa_tload.sv  Function table load from the gbuf
// ============================================================================
module cpr_ppa_tload
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_lut_pkg::*;
  import cpr_ppa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Table load at the head of the command queue, taken once the PPA is idle
  input  logic     i_cmd_valid,
  input  ppa_cmd_t i_cmd,
  input  logic     i_idle,
  output logic     o_cmd_pop,

  // gbuf read port, owned while a load runs
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp,

  // Load port of the table engine
  output logic  o_load_valid,
  output logic  o_load_first,
  output func_e o_load_func,
  output word_t o_load_data,

  // Completion after the last word is loaded
  output tag_event_t o_done,
  output logic       o_busy
);

  typedef logic [LOAD_IDX_W-1:0] load_idx_t;

  // Words of each function's table in this build
  function automatic load_idx_t words_of(func_e func);
    case (func)
      FUNC_EXP:   return load_idx_t'(table_words(0));
      FUNC_RECIP: return load_idx_t'(table_words(1));
      FUNC_RSQRT: return load_idx_t'(table_words(2));
      default:    return load_idx_t'(table_words(3));
    endcase
  endfunction

  // ==========================================================================
  // Reads
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_post_t post;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      active_r;
  tag_t      tag_r;
  func_e     func_r;
  gaddr_t    addr_r;
  load_idx_t words_r;
  load_idx_t sent_r;
  load_idx_t got_r;
  logic      take;
  logic      send;
  logic      last_word;

  assign post      = cmd_post_t'(i_cmd.cmd);
  assign take      = i_cmd_valid && i_idle && !o_busy;
  assign send      = active_r && (sent_r != words_r) && i_rd_ready;
  assign last_word = i_rd_rsp.valid && (got_r + load_idx_t'(1) == words_r);
  assign o_cmd_pop = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      o_done   <= '0;
    end else begin
      o_done <= '{valid: active_r && last_word, tag: tag_r};
      if (take) begin
        active_r <= 1'b1;
      end else if (last_word) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      tag_r   <= i_cmd.tag;
      func_r  <= post.func;
      addr_r  <= gaddr_t'(post.in_base);
      words_r <= words_of(post.func);
      sent_r  <= '0;
      got_r   <= '0;
    end else begin
      if (send) begin
        addr_r <= addr_r + gaddr_t'(1);
        sent_r <= sent_r + load_idx_t'(1);
      end
      if (i_rd_rsp.valid) begin
        got_r <= got_r + load_idx_t'(1);
      end
    end
  end

  assign o_rd_req = '{valid: active_r && (sent_r != words_r), addr: addr_r};

  // ==========================================================================
  // Table words in order
  // ==========================================================================
  assign o_load_valid = active_r && i_rd_rsp.valid;
  assign o_load_first = (got_r == '0);
  assign o_load_func  = func_r;
  assign o_load_data  = i_rd_rsp.data;
  assign o_busy       = active_r || o_done.valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_cmd_is_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> post.opcode == OP_POST && post.table_load &&
             post.func inside {FUNC_EXP, FUNC_RECIP, FUNC_RSQRT, FUNC_SILU});

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && i_rd_rsp.valid |-> got_r != sent_r);
`endif

endmodule
