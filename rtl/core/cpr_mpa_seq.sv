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

  // Tiles, one ahead of the K steps of each
  output logic      o_tile_valid,
  output mpa_tile_t o_tile,
  input  logic      i_tile_ready,

  output logic o_busy
);

  localparam int unsigned DIAG_RUN_W = 19;
  typedef logic signed [DIAG_RUN_W-1:0] diag_run_t;
  localparam diag_run_t DIAG_STEP = diag_run_t'(BLOCK);
  localparam diag_run_t DIAG_HIGH = diag_run_t'(BLOCK - 1);
  localparam diag_run_t DIAG_LOW = -diag_run_t'(BLOCK);

  // Group counts without the top bits that a row count never reaches
  typedef logic [GROUP_W-BLOCK_W-1:0] group_num_t;

  // ==========================================================================
  // Command decode
  // ==========================================================================
  // The post-process fields are read by the PPA from the command itself
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_mm_t mm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    take;

  // The diagonal of a command is the difference of two unsigned fields, so
  // it takes one bit more than they do
  localparam int unsigned DIAG_BASE_W = $bits(mm.init_a) + 1;
  typedef logic signed [DIAG_BASE_W-1:0] diag_base_t;

  assign mm   = cmd_mm_t'(i_issue.cmd);
  assign take = i_issue_valid && o_issue_ready;

  function automatic row_cnt_t group_tail(row_idx_t low);
    return (low == '0) ? row_cnt_t'(BLOCK) : row_cnt_t'(low);
  endfunction

  function automatic group_num_t last_group(logic [ROWS_W-1:0] rows);
    return group_num_t'((rows - ROWS_W'(1)) >> BLOCK_W);
  endfunction

  // ==========================================================================
  // Command registers
  // ==========================================================================
  // A segment keeps only the full groups of its row count, as the low bits
  // equal those of its tail.
  typedef struct packed {
    group_num_t last;
    row_cnt_t   tail;
    group_num_t groups;
    gaddr_t     in1_base;
    gaddr_t     out_base;
    logic       in0_stat;
    logic       rotary;
  } seg_cfg_t;

  logic       active_r;
  logic       setup_r;
  logic       abort_seen_r;
  tag_t       tag_r;
  logic       in0_fp_r;
  op_fmt_e    in0_fmt_r;
  logic       in1_fp_r;
  op_fmt_e    in1_fmt_r;
  out_fmt_e   out_fmt_r;
  logic       masked_r;
  gaddr_t     in0_base_r;
  gaddr_t     in0_pitch_k_r;
  gaddr_t     in0_pitch_g_r;
  gaddr_t     in1_pitch_k_r;
  gaddr_t     in1_pitch_g_r;
  gaddr_t     out_pitch_k_r;
  gaddr_t     out_pitch_g_r;
  group_num_t m_last_r;
  row_cnt_t   m_tail_r;
  kblk_t      k_last_r;
  logic       causal_r;
  logic       preload_r;
  gaddr_t     psum_base_r;
  gaddr_t     psum_pitch_k_r;
  gaddr_t     psum_pitch_g_r;
  diag_base_t diag_base_r;
  seg_idx_t   seg_last_r;
  seg_cfg_t   seg_cfg_r    [MM_SEGS];

  always_ff @(posedge i_clk) begin
    if (take) begin
      tag_r          <= i_issue.tag;
      in0_fp_r       <= mm.in0_fp;
      in0_fmt_r      <= mm.in0_fmt;
      in1_fp_r       <= mm.in1_fp;
      in1_fmt_r      <= mm.in1_fmt;
      out_fmt_r      <= mm.out_fmt;
      masked_r       <= mm.out_masked;
      in0_base_r     <= gaddr_t'(mm.in0_base);
      in0_pitch_k_r  <= gaddr_t'(mm.in0_pitch_k);
      in0_pitch_g_r  <= gaddr_t'(mm.in0_pitch_g);
      in1_pitch_k_r  <= gaddr_t'(mm.in1_pitch_k);
      in1_pitch_g_r  <= gaddr_t'(mm.in1_pitch_g);
      out_pitch_k_r  <= gaddr_t'(mm.out_pitch_k);
      out_pitch_g_r  <= gaddr_t'(mm.out_pitch_g);
      m_last_r       <= last_group(mm.m);
      m_tail_r       <= group_tail(mm.m[BLOCK_W-1:0]);
      k_last_r       <= kblk_t'(mm.k) - kblk_t'(1);
      causal_r       <= (mm.init == INIT_CAUSAL);
      preload_r      <= (mm.init == INIT_PSUM);
      psum_base_r    <= gaddr_t'(mm.init_base);
      psum_pitch_k_r <= gaddr_t'(mm.init_a);
      psum_pitch_g_r <= gaddr_t'(mm.init_b);
      diag_base_r    <= diag_base_t'({1'b0, mm.init_a}) - diag_base_t'({1'b0, mm.init_b});
      seg_last_r     <= seg_idx_t'(mm.nseg_m1);
      for (int g = 0; g < MM_SEGS; g++) begin
        seg_cfg_r[g] <= '{
          last: last_group(mm.seg[g].n),
          tail: group_tail(mm.seg[g].n[BLOCK_W-1:0]),
          groups: group_num_t'(mm.seg[g].n >> BLOCK_W),
          in1_base: gaddr_t'(mm.seg[g].in1_base),
          out_base: gaddr_t'(mm.seg[g].out_base),
          in0_stat: mm.seg[g].in0_stationary,
          rotary: mm.seg[g].rotary
        };
      end
    end
  end

  // ==========================================================================
  // Segment setup
  // ==========================================================================
  // Each segment takes one setup cycle, in which its operand roles are
  // chosen from its own stationary bit.
  seg_idx_t   seg_r;
  n_pos_t     n_base_r;
  seg_cfg_t   seg_cur;
  logic       in0_stat_r;
  logic       rotary_r;
  logic       stat_fp_r;
  op_fmt_e    stat_fmt_r;
  logic       strm_fp_r;
  op_fmt_e    strm_fmt_r;
  gaddr_t     stat_base_r;
  gaddr_t     stat_pitch_k_r;
  gaddr_t     stat_pitch_g_r;
  gaddr_t     strm_pitch_k_r;
  gaddr_t     strm_pitch_g_r;
  group_num_t stat_last_r;
  group_num_t strm_last_r;
  row_cnt_t   stat_tail_r;
  row_cnt_t   strm_tail_r;
  diag_run_t  diag_stat_step;
  n_pos_t     seg_rows;

  assign seg_cur = (seg_r == seg_idx_t'(2)) ? seg_cfg_r[2] :
                   ((seg_r == seg_idx_t'(1)) ? seg_cfg_r[1] : seg_cfg_r[0]);
  assign seg_rows = n_pos_t'({seg_cur.groups, seg_cur.tail[BLOCK_W-1:0]});

  // The diagonal step follows the operand roles, so it is formed from them
  // and not held in flops that would only load constants.
  assign diag_stat_step = in0_stat_r ? DIAG_STEP : -DIAG_STEP;

  always_ff @(posedge i_clk) begin
    if (setup_r) begin
      in0_stat_r <= seg_cur.in0_stat;
      rotary_r   <= seg_cur.rotary;
      if (seg_cur.in0_stat) begin
        stat_fp_r        <= in0_fp_r;
        stat_fmt_r       <= in0_fmt_r;
        strm_fp_r        <= in1_fp_r;
        strm_fmt_r       <= in1_fmt_r;
        stat_base_r      <= in0_base_r;
        stat_pitch_k_r   <= in0_pitch_k_r;
        stat_pitch_g_r   <= in0_pitch_g_r;
        strm_pitch_k_r   <= in1_pitch_k_r;
        strm_pitch_g_r   <= in1_pitch_g_r;
        stat_last_r      <= m_last_r;
        strm_last_r      <= seg_cur.last;
        stat_tail_r      <= m_tail_r;
        strm_tail_r      <= seg_cur.tail;
      end else begin
        stat_fp_r        <= in1_fp_r;
        stat_fmt_r       <= in1_fmt_r;
        strm_fp_r        <= in0_fp_r;
        strm_fmt_r       <= in0_fmt_r;
        stat_base_r      <= seg_cur.in1_base;
        stat_pitch_k_r   <= in1_pitch_k_r;
        stat_pitch_g_r   <= in1_pitch_g_r;
        strm_pitch_k_r   <= in0_pitch_k_r;
        strm_pitch_g_r   <= in0_pitch_g_r;
        stat_last_r      <= seg_cur.last;
        strm_last_r      <= m_last_r;
        stat_tail_r      <= seg_cur.tail;
        strm_tail_r      <= m_tail_r;
      end
    end
  end

  // ==========================================================================
  // Step generation
  // ==========================================================================
  // The step register leaves out the descriptor's row and lane counts, which
  // repeat its own, and the top bit of the clamped diagonal, which repeats
  // its sign. Flops without reset that repeat others power up apart from
  // them, while synthesis joins them.
  typedef logic signed [BLOCK_W:0] diag_near_t;

  typedef struct packed {
    gaddr_t     stat_addr;
    logic       stat_fp;
    op_fmt_e    stat_fmt;
    row_cnt_t   stat_rows;
    gaddr_t     strm_addr;
    logic       strm_fp;
    op_fmt_e    strm_fmt;
    row_cnt_t   strm_rows;
    logic       first;
    logic       last;
    logic       cmd_end;
    tag_t       tag;
    logic       last_tile;
    out_fmt_e   fmt;
    logic       masked;
    gaddr_t     out_addr;
    seg_idx_t   seg;
    logic       in0_stat;
    logic       rotary;
    tile_pos_t  m_tile;
    tile_pos_t  n_tile;
    n_pos_t     n_base;
    logic       causal;
    diag_near_t diag;
    logic       preload;
  } step_hold_t;

  logic       build;
  logic       k_end;
  logic       stat_end;
  logic       strm_end;
  logic       seg_end;
  logic       tile_last;
  logic       cmd_end;
  logic       step_valid_r;
  logic       tile_valid_r;
  step_hold_t step_r;
  mpa_tile_t  tile_r;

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
  gaddr_t    psum_row_addr_r;
  gaddr_t    psum_addr_r;
  diag_run_t diag_row_r;
  diag_run_t diag_r;
  logic      tile_last_r;

  assign build = active_r && !setup_r && (!step_valid_r || i_step_ready) &&
                 ((k_r != '0) || !tile_valid_r || i_tile_ready);

  // Tiles are announced one ahead of their first K step, so that the
  // preload of a tile can start as soon as the tile before it starts. The
  // first tile of a command is announced in the setup of its first segment.
  // A command that an abort ends inside a tile leaves the announcement of
  // the next tile behind, and the issue stage drops it.
  logic     setup_first;
  logic     setup_wait;
  row_cnt_t first_rows;

  assign setup_first = setup_r && (seg_r == '0);
  assign setup_wait  = setup_first && tile_valid_r && !i_tile_ready;
  assign first_rows  = seg_cur.in0_stat ? ((seg_cur.last == '0) ? seg_cur.tail : row_cnt_t'(BLOCK))
                                        : ((m_last_r == '0) ? m_tail_r : row_cnt_t'(BLOCK));
  assign k_end = (k_r == k_last_r);
  assign stat_end = (stat_group_r == group_t'(stat_last_r));
  assign strm_end = (strm_group_r == group_t'(strm_last_r));
  assign seg_end = stat_end && strm_end;

  // An abort seen at the start of a tile makes that tile the last one. A tile
  // already begun runs to its end, and the issue stage closes the command
  // on the tile it has in progress.
  assign tile_last = (k_r == '0) ?
      ((seg_end && (seg_r == seg_last_r)) || i_abort || abort_seen_r) : tile_last_r;
  assign cmd_end = k_end && (tile_last || i_abort || abort_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      setup_r      <= 1'b0;
      abort_seen_r <= 1'b0;
      step_valid_r <= 1'b0;
      tile_valid_r <= 1'b0;
    end else begin
      if (i_step_ready) begin
        step_valid_r <= 1'b0;
      end
      if (i_tile_ready) begin
        tile_valid_r <= 1'b0;
      end
      if (take) begin
        active_r     <= 1'b1;
        setup_r      <= 1'b1;
        abort_seen_r <= 1'b0;
      end else if (build) begin
        step_valid_r <= 1'b1;
        if ((k_r == '0) && !tile_last) begin
          tile_valid_r <= 1'b1;
        end
        if (cmd_end) begin
          active_r <= 1'b0;
        end else if (k_end && seg_end) begin
          setup_r <= 1'b1;
        end
        if (i_abort) begin
          abort_seen_r <= 1'b1;
        end
      end else begin
        if (!setup_wait) begin
          setup_r <= 1'b0;
        end
        if (setup_first && !setup_wait) begin
          tile_valid_r <= 1'b1;
        end
        if (active_r && i_abort) begin
          abort_seen_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      seg_r    <= '0;
      n_base_r <= '0;
    end else if (build && k_end && seg_end && !tile_last) begin
      seg_r    <= seg_r + seg_idx_t'(1);
      n_base_r <= n_base_r + seg_rows;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_r) begin
      strm_group_r      <= '0;
      stat_group_r      <= '0;
      k_r               <= '0;
      stat_group_addr_r <= seg_cur.in0_stat ? in0_base_r : seg_cur.in1_base;
      stat_addr_r       <= seg_cur.in0_stat ? in0_base_r : seg_cur.in1_base;
      strm_group_addr_r <= seg_cur.in0_stat ? seg_cur.in1_base : in0_base_r;
      strm_addr_r       <= seg_cur.in0_stat ? seg_cur.in1_base : in0_base_r;
      out_row_addr_r    <= seg_cur.out_base;
      out_addr_r        <= seg_cur.out_base;
      psum_row_addr_r   <= psum_base_r;
      psum_addr_r       <= psum_base_r;
      diag_row_r        <= diag_run_t'(diag_base_r);
      diag_r            <= diag_run_t'(diag_base_r);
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
          psum_addr_r       <= psum_addr_r + psum_pitch_k_r;
          diag_r            <= diag_r + diag_stat_step;
        end else begin
          stat_group_r      <= '0;
          strm_group_r      <= strm_group_r + group_t'(1);
          stat_group_addr_r <= stat_base_r;
          stat_addr_r       <= stat_base_r;
          strm_group_addr_r <= strm_group_addr_r + strm_pitch_g_r;
          strm_addr_r       <= strm_group_addr_r + strm_pitch_g_r;
          out_row_addr_r    <= out_row_addr_r + out_pitch_g_r;
          out_addr_r        <= out_row_addr_r + out_pitch_g_r;
          psum_row_addr_r   <= psum_row_addr_r + psum_pitch_g_r;
          psum_addr_r       <= psum_row_addr_r + psum_pitch_g_r;
          diag_row_r        <= diag_row_r - diag_stat_step;
          diag_r            <= diag_row_r - diag_stat_step;
        end
      end
    end
  end

  // Step and tile registers
  row_cnt_t   strm_rows;
  row_cnt_t   stat_rows;
  diag_near_t diag_clamped;

  assign strm_rows = strm_end ? strm_tail_r : row_cnt_t'(BLOCK);
  assign stat_rows = stat_end ? stat_tail_r : row_cnt_t'(BLOCK);

  always_comb begin
    if (diag_r > DIAG_HIGH) begin
      diag_clamped = diag_near_t'(DIAG_HIGH);
    end else if (diag_r < DIAG_LOW) begin
      diag_clamped = diag_near_t'(DIAG_LOW);
    end else begin
      diag_clamped = diag_near_t'(diag_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (build) begin
      step_r.stat_addr <= stat_addr_r;
      step_r.stat_fp   <= stat_fp_r;
      step_r.stat_fmt  <= stat_fmt_r;
      step_r.stat_rows <= stat_rows;
      step_r.strm_addr <= strm_addr_r;
      step_r.strm_fp   <= strm_fp_r;
      step_r.strm_fmt  <= strm_fmt_r;
      step_r.strm_rows <= strm_rows;
      step_r.first     <= (k_r == '0);
      step_r.last      <= k_end;
      step_r.cmd_end   <= cmd_end;
      step_r.tag       <= tag_r;
      step_r.last_tile <= tile_last;
      step_r.fmt       <= out_fmt_r;
      step_r.masked    <= masked_r;
      step_r.out_addr  <= out_addr_r;
      step_r.seg       <= seg_r;
      step_r.in0_stat  <= in0_stat_r;
      step_r.rotary    <= rotary_r;
      step_r.m_tile    <= tile_pos_t'(in0_stat_r ? stat_group_r : strm_group_r);
      step_r.n_tile    <= tile_pos_t'(in0_stat_r ? strm_group_r : stat_group_r);
      step_r.n_base    <= n_base_r;
      step_r.causal    <= causal_r;
      step_r.diag      <= diag_clamped;
      step_r.preload   <= preload_r;
    end
    // The tile after the current one, or the first of the next segment,
    // whose entry carries no preload because segments exclude the inits
    if (setup_first && !setup_wait) begin
      tile_r.tag     <= tag_r;
      tile_r.preload <= preload_r;
      tile_r.addr    <= psum_base_r;
      tile_r.rows    <= first_rows;
    end else if (build && (k_r == '0)) begin
      tile_r.tag     <= tag_r;
      tile_r.preload <= preload_r && !seg_end;
      if (!stat_end) begin
        tile_r.addr <= psum_addr_r + psum_pitch_k_r;
        tile_r.rows <= strm_rows;
      end else begin
        tile_r.addr <= psum_row_addr_r + psum_pitch_g_r;
        tile_r.rows <= (strm_group_r + group_t'(1) == group_t'(strm_last_r)) ? strm_tail_r : row_cnt_t'(BLOCK);
      end
    end
  end

  assign o_step_valid  = step_valid_r;
  assign o_step.stat_addr      = step_r.stat_addr;
  assign o_step.stat_fp        = step_r.stat_fp;
  assign o_step.stat_fmt       = step_r.stat_fmt;
  assign o_step.stat_rows      = step_r.stat_rows;
  assign o_step.strm_addr      = step_r.strm_addr;
  assign o_step.strm_fp        = step_r.strm_fp;
  assign o_step.strm_fmt       = step_r.strm_fmt;
  assign o_step.strm_rows      = step_r.strm_rows;
  assign o_step.first          = step_r.first;
  assign o_step.last           = step_r.last;
  assign o_step.cmd_end        = step_r.cmd_end;
  assign o_step.desc.tag       = step_r.tag;
  assign o_step.desc.last_tile = step_r.last_tile;
  assign o_step.desc.fmt       = step_r.fmt;
  assign o_step.desc.masked    = step_r.masked;
  assign o_step.desc.out_addr  = step_r.out_addr;
  assign o_step.desc.rows      = step_r.strm_rows;
  assign o_step.desc.lanes     = step_r.stat_rows;
  assign o_step.desc.seg       = step_r.seg;
  assign o_step.desc.in0_stat  = step_r.in0_stat;
  assign o_step.desc.rotary    = step_r.rotary;
  assign o_step.desc.m_tile    = step_r.m_tile;
  assign o_step.desc.n_tile    = step_r.n_tile;
  assign o_step.desc.n_base    = step_r.n_base;
  assign o_step.desc.causal    = step_r.causal;
  assign o_step.desc.diag      = diag_t'(step_r.diag);
  assign o_step.desc.preload   = step_r.preload;
  assign o_tile_valid  = tile_valid_r;
  assign o_tile        = tile_r;
  assign o_issue_ready = !active_r && !i_abort;
  assign o_busy        = active_r || step_valid_r || tile_valid_r;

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
    take |-> mm.opcode == OP_TMATMUL && mm.nseg_m1 != seg_idx_t'(MM_SEGS) &&
             mm.init != init_mode_e'(3) && (mm.nseg_m1 == '0 || mm.init == INIT_ZERO));

  a_issue_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> mm.k != '0 && mm.m != '0 && mm.seg[0].n != '0 &&
             (mm.nseg_m1 < seg_idx_t'(1) || mm.seg[1].n != '0) &&
             (mm.nseg_m1 < seg_idx_t'(2) || mm.seg[2].n != '0));

  a_no_take_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !take);

  // A command ends exactly on the step that carries its last tile
  a_end_on_last_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    build && k_end |->
      (tile_last == (seg_end && seg_r == seg_last_r)) || i_abort || abort_seen_r);

  a_tile_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_valid && !i_tile_ready |=> o_tile_valid && $stable(
    o_tile
  ));

  a_seg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> seg_r <= seg_last_r);

  a_no_x_step_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_step_ready));

endmodule
