// ============================================================================
// cpr_mpa_seq.sv  TMATMUL tile loops and K step generation
// ============================================================================
module cpr_mpa_seq
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_mpa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Commands
  input  logic        i_issue_valid,
  input  core_issue_t i_issue,
  output logic        o_issue_ready,
  input  logic        i_abort,

  // K steps
  output logic      o_step_valid,
  output mpa_step_t o_step,
  input  logic      i_step_ready,

  output logic o_busy
);

  // ==========================================================================
  // Command decode
  // ==========================================================================
  // The post-process, init and extra segment fields are checked by the
  // decoder, which rejects every command that uses them
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_mm_t  mm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     take;
  logic     in0_stat;
  row_cnt_t in0_tail;
  row_cnt_t in1_tail;
  group_t   in0_last_group;
  group_t   in1_last_group;

  assign mm       = cmd_mm_t'(i_issue.cmd);
  assign in0_stat = mm.seg[0].in0_stationary;
  assign take     = i_issue_valid && o_issue_ready;

  function automatic row_cnt_t group_tail(row_idx_t low);
    return (low == '0) ? row_cnt_t'(BLOCK) : row_cnt_t'(low);
  endfunction

  function automatic group_t last_group(logic [12:0] rows);
    return group_t'((rows - 13'd1) >> BLOCK_W);
  endfunction

  assign in0_tail       = group_tail(mm.m[BLOCK_W-1:0]);
  assign in1_tail       = group_tail(mm.seg[0].n[BLOCK_W-1:0]);
  assign in0_last_group = last_group(mm.m);
  assign in1_last_group = last_group(mm.seg[0].n);

  // ==========================================================================
  // Command registers
  // ==========================================================================
  logic      active_r;
  logic      abort_seen_r;
  tag_t      tag_r;
  op_fmt_e   stat_fmt_r;
  op_fmt_e   strm_fmt_r;
  out_fmt_e  out_fmt_r;
  logic      masked_r;
  gaddr_t    stat_base_r;
  gaddr_t    stat_pitch_k_r;
  gaddr_t    stat_pitch_g_r;
  gaddr_t    strm_pitch_k_r;
  gaddr_t    strm_pitch_g_r;
  gaddr_t    out_pitch_k_r;
  gaddr_t    out_pitch_g_r;
  group_t    stat_last_r;
  group_t    strm_last_r;
  row_cnt_t  stat_tail_r;
  row_cnt_t  strm_tail_r;
  kblk_t     k_last_r;
  logic      in0_stat_r;

  // Loop position
  group_t    strm_group_r;
  group_t    stat_group_r;
  kblk_t     k_r;
  gaddr_t    stat_group_addr_r;
  gaddr_t    stat_addr_r;
  gaddr_t    strm_group_addr_r;
  gaddr_t    strm_addr_r;
  gaddr_t    out_row_addr_r;
  gaddr_t    out_addr_r;
  logic      tile_last_r;

  logic      step_valid_r;
  mpa_step_t step_r;

  always_ff @(posedge i_clk) begin
    if (take) begin
      tag_r         <= i_issue.tag;
      out_fmt_r     <= mm.out_fmt;
      masked_r      <= mm.out_masked;
      out_pitch_k_r <= gaddr_t'(mm.out_pitch_k);
      out_pitch_g_r <= gaddr_t'(mm.out_pitch_g);
      k_last_r      <= kblk_t'(mm.k) - kblk_t'(1);
      in0_stat_r    <= in0_stat;
      if (in0_stat) begin
        stat_fmt_r     <= mm.in0_fmt;
        strm_fmt_r     <= mm.in1_fmt;
        stat_base_r    <= gaddr_t'(mm.in0_base);
        stat_pitch_k_r <= gaddr_t'(mm.in0_pitch_k);
        stat_pitch_g_r <= gaddr_t'(mm.in0_pitch_g);
        strm_pitch_k_r <= gaddr_t'(mm.in1_pitch_k);
        strm_pitch_g_r <= gaddr_t'(mm.in1_pitch_g);
        stat_last_r    <= in0_last_group;
        strm_last_r    <= in1_last_group;
        stat_tail_r    <= in0_tail;
        strm_tail_r    <= in1_tail;
      end else begin
        stat_fmt_r     <= mm.in1_fmt;
        strm_fmt_r     <= mm.in0_fmt;
        stat_base_r    <= gaddr_t'(mm.seg[0].in1_base);
        stat_pitch_k_r <= gaddr_t'(mm.in1_pitch_k);
        stat_pitch_g_r <= gaddr_t'(mm.in1_pitch_g);
        strm_pitch_k_r <= gaddr_t'(mm.in0_pitch_k);
        strm_pitch_g_r <= gaddr_t'(mm.in0_pitch_g);
        stat_last_r    <= in1_last_group;
        strm_last_r    <= in0_last_group;
        stat_tail_r    <= in1_tail;
        strm_tail_r    <= in0_tail;
      end
    end
  end

  // ==========================================================================
  // Step generation
  // ==========================================================================
  logic build;
  logic k_end;
  logic stat_end;
  logic strm_end;
  logic tile_last;
  logic cmd_end;

  assign build = active_r && (!step_valid_r || i_step_ready);
  assign k_end = (k_r == k_last_r);
  assign stat_end = (stat_group_r == stat_last_r);
  assign strm_end = (strm_group_r == strm_last_r);

  // An abort seen at the start of a tile makes that tile the last one. A tile
  // already begun runs to its end, and the issue stage closes the command
  // on the tile it has in progress.
  assign tile_last = (k_r == '0) ? ((stat_end && strm_end) || i_abort || abort_seen_r)
                                 : tile_last_r;
  assign cmd_end = k_end && (tile_last || i_abort || abort_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      abort_seen_r <= 1'b0;
      step_valid_r <= 1'b0;
    end else begin
      if (i_step_ready) begin
        step_valid_r <= 1'b0;
      end
      if (take) begin
        active_r     <= 1'b1;
        abort_seen_r <= 1'b0;
      end else if (build) begin
        step_valid_r <= 1'b1;
        if (cmd_end) begin
          active_r <= 1'b0;
        end
        if (i_abort) begin
          abort_seen_r <= 1'b1;
        end
      end else if (active_r && i_abort) begin
        abort_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      strm_group_r      <= '0;
      stat_group_r      <= '0;
      k_r               <= '0;
      stat_group_addr_r <= gaddr_t'(in0_stat ? mm.in0_base : mm.seg[0].in1_base);
      stat_addr_r       <= gaddr_t'(in0_stat ? mm.in0_base : mm.seg[0].in1_base);
      strm_group_addr_r <= gaddr_t'(in0_stat ? mm.seg[0].in1_base : mm.in0_base);
      strm_addr_r       <= gaddr_t'(in0_stat ? mm.seg[0].in1_base : mm.in0_base);
      out_row_addr_r    <= gaddr_t'(mm.seg[0].out_base);
      out_addr_r        <= gaddr_t'(mm.seg[0].out_base);
    end else if (build) begin
      tile_last_r <= tile_last;
      if (!k_end) begin
        k_r         <= k_r + kblk_t'(1);
        stat_addr_r <= stat_addr_r + stat_pitch_k_r;
        strm_addr_r <= strm_addr_r + strm_pitch_k_r;
      end else begin
        k_r <= '0;
        if (!stat_end) begin
          stat_group_r      <= stat_group_r + group_t'(1);
          stat_group_addr_r <= stat_group_addr_r + stat_pitch_g_r;
          stat_addr_r       <= stat_group_addr_r + stat_pitch_g_r;
          strm_addr_r       <= strm_group_addr_r;
          out_addr_r        <= out_addr_r + out_pitch_k_r;
        end else begin
          stat_group_r      <= '0;
          strm_group_r      <= strm_group_r + group_t'(1);
          stat_group_addr_r <= stat_base_r;
          stat_addr_r       <= stat_base_r;
          strm_group_addr_r <= strm_group_addr_r + strm_pitch_g_r;
          strm_addr_r       <= strm_group_addr_r + strm_pitch_g_r;
          out_row_addr_r    <= out_row_addr_r + out_pitch_g_r;
          out_addr_r        <= out_row_addr_r + out_pitch_g_r;
        end
      end
    end
  end

  // Step register
  always_ff @(posedge i_clk) begin
    if (build) begin
      step_r.stat_addr      <= stat_addr_r;
      step_r.stat_fmt       <= stat_fmt_r;
      step_r.stat_rows      <= stat_end ? stat_tail_r : row_cnt_t'(BLOCK);
      step_r.strm_addr      <= strm_addr_r;
      step_r.strm_fmt       <= strm_fmt_r;
      step_r.strm_rows      <= strm_end ? strm_tail_r : row_cnt_t'(BLOCK);
      step_r.first          <= (k_r == '0);
      step_r.last           <= k_end;
      step_r.cmd_end        <= cmd_end;
      step_r.desc.tag       <= tag_r;
      step_r.desc.last_tile <= tile_last;
      step_r.desc.fmt       <= out_fmt_r;
      step_r.desc.masked    <= masked_r;
      step_r.desc.out_addr  <= out_addr_r;
      step_r.desc.rows      <= strm_end ? strm_tail_r : row_cnt_t'(BLOCK);
      step_r.desc.lanes     <= stat_end ? stat_tail_r : row_cnt_t'(BLOCK);
      step_r.desc.seg       <= '0;
      step_r.desc.in0_stat  <= in0_stat_r;
      step_r.desc.rotary    <= 1'b0;
      step_r.desc.m_tile    <= tile_pos_t'(in0_stat_r ? stat_group_r : strm_group_r);
      step_r.desc.n_tile    <= tile_pos_t'(in0_stat_r ? strm_group_r : stat_group_r);
      step_r.desc.n_base    <= '0;
      step_r.desc.causal    <= 1'b0;
      step_r.desc.diag      <= '0;
      step_r.desc.preload   <= 1'b0;
    end
  end

  assign o_step_valid  = step_valid_r;
  assign o_step        = step_r;
  assign o_issue_ready = !active_r && !i_abort;
  assign o_busy        = active_r || step_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_step_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_step_valid && !i_step_ready |=> o_step_valid && $stable(
    o_step
  ));

  a_issue_opcode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> mm.opcode == OP_TMATMUL && mm.nseg_m1 == 2'd0 && mm.init == INIT_ZERO);

  a_issue_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> mm.k != '0 && mm.m != '0 && mm.seg[0].n != '0);

  a_no_take_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !take);

  // A command ends exactly on the step that carries its last tile
  a_end_on_last_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    build && k_end |-> (tile_last == (stat_end && strm_end)) || i_abort || abort_seen_r);

  a_no_x_step_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_step_ready));

endmodule
