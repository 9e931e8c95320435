// ============================================================================
// cpr_tmu_rmw.sv  Tensor unit row merge and requantizer pipeline
// ============================================================================
module cpr_tmu_rmw
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_tmu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Operations with their read data, in issue order
  input logic    i_valid,
  input tmu_op_t i_op,
  input word_t   i_data,

  // Words to write and end markers
  output logic     o_valid,
  output tmu_out_t o_out,

  output logic o_busy
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned Q_W = 4;
  localparam int unsigned Q_MAX = ELEM_W;
  localparam int unsigned D_W = EXP_W + 2;
  localparam int unsigned RIGHT_MAX = ELEM_W + 1;
  localparam int unsigned LEFT_MAX = ELEM_W - 1;
  localparam int unsigned WIDE_W = 2 * ELEM_W + 1;

  typedef logic [Q_W-1:0] q_t;
  typedef logic [Q_MAX-1:0] thermo_t;
  typedef logic signed [D_W-1:0] dexp_t;
  // The registered top of a new element fits one bit less, whose top bit
  // would only copy the sign
  typedef logic signed [D_W-2:0] dtop_t;

  // Element after the shift to the block exponent, before rounding
  typedef struct packed {
    elem_t low;
    logic  guard;
    logic  sticky;
    logic  over;
    logic  negative;
  } part_t;

  localparam dexp_t TOP_MIN = -dexp_t'(112);

  // Place of the highest significant bit: the FI32 exponent of m x 2^E,
  // plus 16, is E + q - 8. Zero gives 0, -1 gives 1, -128 and 127 give 8.
  function automatic q_t elem_q(elem_t m);
    q_t q;
    q = (m == '0) ? q_t'(0) : q_t'(1);
    for (int j = 0; j < ELEM_W - 1; j++) begin
      if (m[j] != m[ELEM_W-1]) begin
        q = q_t'(j + 2);
      end
    end
    return q;
  endfunction

  // Bit k is set when q is above k, so that the largest q of a set of
  // elements is the OR of their codes
  function automatic thermo_t q_thermo(q_t q);
    thermo_t t;
    for (int k = 0; k < Q_MAX; k++) begin
      t[k] = q > q_t'(k);
    end
    return t;
  endfunction

  function automatic q_t thermo_q(thermo_t t);
    q_t q;
    q = '0;
    for (int k = 0; k < Q_MAX; k++) begin
      if (t[k]) begin
        q = q_t'(k + 1);
      end
    end
    return q;
  endfunction

  function automatic elem_t word_elem(word_t word, int unsigned i);
    return word[i*ELEM_W+:ELEM_W];
  endfunction

  // ==========================================================================
  // Captured words
  // ==========================================================================
  // The source exponent word, the token row and the destination exponent
  // word are held for the rows of their move, which follow in order.
  word_t src_exp_r;
  word_t token_r;
  word_t dst_exp_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_op.op == TOP_SRC_EXP) begin
      src_exp_r <= i_data;
    end
    if (i_valid && i_op.op == TOP_SRC_ROW) begin
      token_r <= i_data;
    end
    if (i_valid && i_op.op == TOP_DST_EXP) begin
      dst_exp_r <= i_data;
    end
  end

  // ==========================================================================
  // Stage X: row word and its bytes
  // ==========================================================================
  logic    x_valid_r;
  tmu_op_t x_op_r;
  word_t   x_word_r;
  bexp_t   x_esrc_r;
  bexp_t   x_eold_r;
  elem_t   x_tok_r;

  always_ff @(posedge i_clk) begin
    x_op_r   <= i_op;
    x_word_r <= (i_op.op == TOP_ROW && i_op.kind == TMU_ZERO) ? '0 : i_data;
    x_esrc_r <= src_exp_r[i_op.sbyte*EXP_W+:EXP_W];
    x_eold_r <= dst_exp_r[i_op.dbyte*EXP_W+:EXP_W];
    x_tok_r  <= token_r[i_op.dbyte*ELEM_W+:ELEM_W];
  end

  // ==========================================================================
  // Stage M: merge and the exponent search over the older elements
  // ==========================================================================
  logic    x_append;
  word_t   merged;
  thermo_t old_thermo;
  q_t      new_q;

  assign x_append = (x_op_r.op == TOP_ROW) && (x_op_r.kind == TMU_APPEND);
  assign new_q    = elem_q(x_tok_r);

  always_comb begin
    merged     = x_word_r;
    old_thermo = '0;
    if (x_append) begin
      merged[x_op_r.pos*ELEM_W+:ELEM_W] = x_tok_r;
    end
    for (int i = 0; i < BLOCK; i++) begin
      if (!(x_append && x_op_r.pos == tmu_byte_t'(i))) begin
        old_thermo |= q_thermo(elem_q(word_elem(x_word_r, i)));
      end
    end
  end

  logic    m_valid_r;
  logic    m_append_r;
  tmu_op_t m_op_r;
  word_t   m_word_r;
  thermo_t m_old_thermo_r;
  logic    m_new_live_r;
  dtop_t   m_top_new_r;
  bexp_t   m_esrc_r;
  bexp_t   m_eold_r;

  always_ff @(posedge i_clk) begin
    m_append_r     <= x_append;
    m_op_r         <= x_op_r;
    m_word_r       <= merged;
    m_old_thermo_r <= old_thermo;
    m_new_live_r   <= new_q != '0;
    m_top_new_r    <= dtop_t'(dexp_t'(x_esrc_r) + dexp_t'(new_q) - dexp_t'(8));
    m_esrc_r       <= x_esrc_r;
    m_eold_r       <= x_eold_r;
  end

  // ==========================================================================
  // Stage E: block exponent and shift amounts
  // ==========================================================================
  // Every element is an exact value m x 2^E, so its FI32 conversion has the
  // exponent max(-128, E + q - 24) and the requantized block exponent is the
  // largest max(-112, E + q - 8) among the non-zero elements. The FI32
  // rounding of the element m x 2^(E - Eb) is formed from m directly.
  q_t    old_q;
  dexp_t top_old;
  dexp_t top;
  bexp_t block_exp;
  dexp_t d_old;
  dexp_t d_new;
  bexp_t exp_byte;

  always_comb begin
    old_q   = thermo_q(m_old_thermo_r);
    top_old = dexp_t'(m_eold_r) + dexp_t'(old_q) - dexp_t'(8);
    if (old_q == '0) begin
      top = dexp_t'(m_top_new_r);
    end else if (!m_new_live_r) begin
      top = top_old;
    end else begin
      top = (top_old > dexp_t'(m_top_new_r)) ? top_old : dexp_t'(m_top_new_r);
    end
    if (old_q == '0 && !m_new_live_r) begin
      block_exp = BLOCK_EXP_EMPTY;
    end else begin
      block_exp = bexp_t'((top < TOP_MIN) ? TOP_MIN : top);
    end

    d_old = '0;
    d_new = '0;
    if (m_append_r) begin
      d_old = dexp_t'(block_exp) - dexp_t'(m_eold_r);
      d_new = dexp_t'(block_exp) - dexp_t'(m_esrc_r);
    end

    case (m_op_r.kind)
      TMU_APPEND: exp_byte = block_exp;
      TMU_ZERO:   exp_byte = BLOCK_EXP_EMPTY;
      default:    exp_byte = m_esrc_r;
    endcase
  end

  logic    e_valid_r;
  tmu_op_t e_op_r;
  word_t   e_word_r;
  dexp_t   e_d_old_r;
  dexp_t   e_d_new_r;
  logic    e_append_r;
  bexp_t   e_exp_byte_r;

  always_ff @(posedge i_clk) begin
    e_op_r       <= m_op_r;
    e_word_r     <= m_word_r;
    e_d_old_r    <= d_old;
    e_d_new_r    <= d_new;
    e_append_r   <= m_append_r;
    e_exp_byte_r <= exp_byte;
  end

  // ==========================================================================
  // Stage H: shift to the block exponent
  // ==========================================================================
  part_t part[BLOCK];

  always_comb begin
    for (int i = 0; i < BLOCK; i++) begin
      dexp_t                    d;
      elem_t                    m;
      logic signed [WIDE_W-1:0] wide;
      logic signed [2*ELEM_W-1:0] raised;
      int unsigned              left;
      int unsigned              right;

      m = word_elem(e_word_r, i);
      d = (e_append_r && e_op_r.pos == tmu_byte_t'(i)) ? e_d_new_r : e_d_old_r;

      // Both directions are formed and the sign of d picks one. A non-zero
      // element never moves up past its redundant sign bits.
      left   = (d < -dexp_t'(LEFT_MAX)) ? LEFT_MAX : int'(-int'(d));
      right  = (d > dexp_t'(RIGHT_MAX)) ? RIGHT_MAX : int'(d);
      raised = (2 * ELEM_W)'(m) <<< left;
      wide   = $signed({m, {(WIDE_W - ELEM_W) {1'b0}}}) >>> right;

      part[i].negative = m[ELEM_W-1];
      if (d < 0) begin
        part[i].low    = raised[ELEM_W-1:0];
        part[i].guard  = 1'b0;
        part[i].sticky = 1'b0;
        part[i].over   = (d < -dexp_t'(LEFT_MAX)) && (m != '0) ||
                         !((raised[2*ELEM_W-1:ELEM_W-1] == '0) || (&raised[2*ELEM_W-1:ELEM_W-1]));
      end else begin
        part[i].low    = wide[WIDE_W-1-:ELEM_W];
        part[i].guard  = wide[WIDE_W-ELEM_W-1];
        part[i].sticky = |wide[WIDE_W-ELEM_W-2:0];
        part[i].over   = 1'b0;
      end
    end
  end

  logic    h_valid_r;
  // The read and byte fields have been used by now
  /* verilator lint_off UNUSEDSIGNAL */
  tmu_op_t h_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  part_t   h_part_r     [BLOCK];
  bexp_t   h_exp_byte_r;

  always_ff @(posedge i_clk) begin
    h_op_r       <= e_op_r;
    h_part_r     <= part;
    h_exp_byte_r <= e_exp_byte_r;
  end

  // ==========================================================================
  // Stage R: round, saturate and merge the exponent word
  // ==========================================================================
  word_t row_word;
  logic  any_over;

  always_comb begin
    any_over = 1'b0;
    for (int i = 0; i < BLOCK; i++) begin
      logic signed [ELEM_W:0] sum;
      elem_t                  elem;
      sum = (ELEM_W + 1)'(h_part_r[i].low) +
            (ELEM_W + 1)'(h_part_r[i].guard && (h_part_r[i].sticky || h_part_r[i].low[0]));
      if (h_part_r[i].over) begin
        elem = h_part_r[i].negative ? -8'sd128 : 8'sd127;
      end else if (sum > 9'sd127) begin
        elem = 8'sd127;
      end else if (sum < -9'sd128) begin
        elem = -8'sd128;
      end else begin
        elem = elem_t'(sum);
      end
      row_word[i*ELEM_W+:ELEM_W] = elem;
      any_over = any_over || h_part_r[i].over;
    end
  end

  // The destination exponent word passes the datapath unchanged and is
  // loaded here, then each row places its byte, and the end of the move
  // writes the word once. An end that rides on the next move's exponent
  // read writes the word before that read loads it.
  word_t exp_word_r;

  always_ff @(posedge i_clk) begin
    if (h_valid_r && h_op_r.op == TOP_DST_EXP) begin
      exp_word_r <= row_word;
    end else if (h_valid_r && h_op_r.op == TOP_ROW) begin
      exp_word_r[h_op_r.dbyte*EXP_W+:EXP_W] <= h_exp_byte_r;
    end
  end

  assign o_valid        = h_valid_r && (h_op_r.wr || h_op_r.move_end || h_op_r.cmd_last);
  assign o_out.wr       = h_op_r.wr;
  assign o_out.move_end = h_op_r.move_end;
  assign o_out.cmd_last = h_op_r.cmd_last;
  assign o_out.tag      = h_op_r.tag;
  assign o_out.addr     = h_op_r.waddr;
  assign o_out.data     = (h_op_r.op == TOP_ROW) ? row_word : exp_word_r;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
      m_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
      h_valid_r <= 1'b0;
    end else begin
      x_valid_r <= i_valid;
      m_valid_r <= x_valid_r;
      e_valid_r <= m_valid_r;
      h_valid_r <= e_valid_r;
    end
  end

  assign o_busy = x_valid_r || m_valid_r || e_valid_r || h_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_in_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_op));

  a_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h_valid_r && h_op_r.op == TOP_ROW |-> !$isunknown({row_word, h_exp_byte_r}));

  // An exact element never leaves the range after the shift
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h_valid_r && h_op_r.op == TOP_ROW |-> !any_over);

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> !$isunknown({o_out.wr, o_out.move_end, o_out.cmd_last, o_out.tag}));

endmodule
