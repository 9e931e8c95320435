// ============================================================================
// cpr_ppa_fetch.sv  PPA tile walker and operand reads
// ============================================================================
module cpr_ppa_fetch
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_ppa_pkg::*;
#(
  localparam int unsigned IN_POP_W  = $clog2(IN_BEAT_WORDS + 1),
  localparam int unsigned IN_CNT_W  = $clog2(IN_FIFO_DEPTH + 1),
  localparam int unsigned AUX_CNT_W = $clog2(AUX_FIFO_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_abort,

  // Commands in issue order
  input  logic     i_cmd_valid,
  input  ppa_cmd_t i_cmd,
  output logic     o_cmd_pop,

  // Tile records, oldest first, with their vector words
  output logic      o_rec_valid,
  output tile_rec_t o_rec,
  output word_t     o_rec_words[HDR_READS],
  input  logic      i_rec_pop,

  // A TMATMUL closed by the MPA before its last tile
  input logic    i_close,
  input cmd_id_t i_close_id,

  // POST input and auxiliary (combine, cos and sin) row streams
  output stream_t                 o_in_head  [IN_BEAT_WORDS],
  output logic    [ IN_CNT_W-1:0] o_in_count,
  input  logic    [ IN_POP_W-1:0] i_in_pop,
  output stream_t                 o_aux_head [2],
  output logic    [AUX_CNT_W-1:0] o_aux_count,
  input  logic    [          1:0] i_aux_pop,

  // gbuf read port
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp,

  output logic o_busy
);

  // ==========================================================================
  // Types
  // ==========================================================================
  localparam int unsigned GROUP_W = ROWS_W;
  localparam int unsigned PEND_W = $clog2(HDR_READS + 1);
  localparam int unsigned FLIGHT_W = $clog2(RD_FLIGHT + 1);
  localparam int unsigned STEP_IN_EXP = 0;
  localparam int unsigned STEP_IN_WORD = 1;
  localparam int unsigned STEP_AUX_EXP = 1 + FI32_ROW_WORDS;
  localparam int unsigned STEP_AUX_ROW = 3 + FI32_ROW_WORDS;
  localparam int unsigned STEP_W = $clog2(ROW_STEPS);
  localparam int unsigned VWORD_W = $clog2(VEC_WORDS);

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [STEP_W-1:0] step_t;

  typedef struct packed {
    logic     by_lane;
    vofs_t    offset;
    gaddr_t   word0;
    row_cnt_t words;
  } vec_place_t;

  // The tail of a count reads only its low bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic row_cnt_t group_tail(logic [12:0] rows);
    return (rows[BLOCK_W-1:0] == '0) ? row_cnt_t'(BLOCK) : row_cnt_t'(rows[BLOCK_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic group_t last_group(logic [12:0] count);
    return group_t'((count - 13'd1) >> BLOCK_W);
  endfunction

  // Placement of a tile's slice of an FI32 vector
  function automatic vec_place_t vec_place(vec_mode_e mode, logic [15:0] base, vidx_t n_index,
                                           vidx_t m_index, logic lane_is_n, row_cnt_t rows,
                                           row_cnt_t lanes);
    vec_place_t place;
    vidx_t      first;
    row_cnt_t   count;
    vidx_t      span;
    place.by_lane = (mode == VEC_N) ? lane_is_n : !lane_is_n;
    first         = (mode == VEC_N) ? n_index : m_index;
    count         = place.by_lane ? lanes : rows;
    place.offset  = vofs_t'(first % vidx_t'(FI32_PER_WORD));
    place.word0   = gaddr_t'(base + first / vidx_t'(FI32_PER_WORD));
    span          = vidx_t'(place.offset) + vidx_t'(count) - vidx_t'(1);
    place.words   = row_cnt_t'(span / vidx_t'(FI32_PER_WORD)) + row_cnt_t'(1);
    if (mode == VEC_OFF || mode == VEC_IMM) begin
      place.words = '0;
    end
    return place;
  endfunction

  // ==========================================================================
  // Command
  // ==========================================================================
  // Each class view leaves the fields of the MPA and the checked reserved
  // fields unread
  /* verilator lint_off UNUSEDSIGNAL */
  ppa_cmd_t  cmd_r;
  cmd_mm_t   mm;
  cmd_post_t post;
  mm_seg_t   seg;
  pp_ctl_t   pp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      is_post;
  logic      cmd_active_r;
  logic      setup_r;
  logic      abort_seen_r;
  cmd_id_t   cmd_id_r;
  logic      take;
  logic      close_here;

  logic [1:0] seg_r;
  gaddr_t     seg_next_base;

  // The segment after seg_r, read with constant indices so that no read
  // passes the three segments (the decoder rejects nseg_m1 = 3)
  always_comb begin
    case (seg_r)
      2'd0:    seg_next_base = gaddr_t'(mm.seg[1].out_base);
      default: seg_next_base = gaddr_t'(mm.seg[2].out_base);
    endcase
  end
  group_t     gi_r;
  group_t     gj_r;
  vidx_t      nofs_r;
  gaddr_t     out_row_r;
  gaddr_t     out_tile_r;
  gaddr_t     cmb_row_r;
  gaddr_t     cmb_tile_r;
  gaddr_t     in_row_r;
  gaddr_t     in_tile_r;
  vidx_t      rot_row_r;
  vidx_t      rot_tile_r;
  vidx_t      rot_first_r;

  assign mm      = cmd_mm_t'(cmd_r.cmd);
  assign post    = cmd_post_t'(cmd_r.cmd);
  assign is_post = (cmd_r.cmd[7:0] == OP_POST);
  always_comb begin
    case (seg_r)
      2'd0:    seg = mm.seg[0];
      2'd1:    seg = mm.seg[1];
      default: seg = mm.seg[2];
    endcase
  end
  assign pp      = is_post ? post.pp : mm.pp;

  assign take       = !cmd_active_r && i_cmd_valid;
  assign o_cmd_pop  = take;
  assign close_here = i_close && (i_close_id == cmd_id_r) && cmd_active_r;

  // ==========================================================================
  // Tile geometry
  // ==========================================================================
  logic [12:0] strm_count;
  logic [12:0] stat_count;
  group_t      gi_last;
  group_t      gj_last;
  logic        gi_end;
  logic        gj_end;
  logic        seg_end;
  row_cnt_t    tile_rows;
  row_cnt_t    tile_lanes;
  logic        lane_is_n;
  vidx_t       row_index;
  vidx_t       lane_index;
  vidx_t       n_index;
  vidx_t       m_index;
  logic        tile_last;
  vec_place_t  bias_place;
  vec_place_t  scale_place;
  logic        rotary;
  logic        use_cmb;
  tile_rec_t   rec;
  row_job_t    job;

  always_comb begin
    if (is_post) begin
      strm_count = post.rows;
      stat_count = 13'(post.blocks) << BLOCK_W;
      gj_last    = group_t'(post.blocks) - group_t'(1);
    end else begin
      strm_count = seg.in0_stationary ? seg.n : mm.m;
      stat_count = seg.in0_stationary ? mm.m : seg.n;
      gj_last    = last_group(stat_count);
    end
    gi_last    = last_group(strm_count);
    gi_end     = (gi_r == gi_last);
    gj_end     = (gj_r == gj_last);
    seg_end    = is_post || (seg_r == mm.nseg_m1);
    tile_rows  = gi_end ? group_tail(strm_count) : row_cnt_t'(BLOCK);
    tile_lanes = gj_end ? group_tail(stat_count) : row_cnt_t'(BLOCK);
    tile_last  = gi_end && gj_end && seg_end;

    // Index of the first row and lane of the tile along N and M
    lane_is_n  = is_post || !seg.in0_stationary;
    row_index  = vidx_t'(gi_r) << BLOCK_W;
    lane_index = vidx_t'(gj_r) << BLOCK_W;
    n_index    = nofs_r + (lane_is_n ? lane_index : row_index);
    m_index    = lane_is_n ? row_index : lane_index;

    bias_place  = vec_place(pp.bias_mode, mm.bias_arg[15:0], n_index, m_index, lane_is_n,
                            tile_rows, tile_lanes);
    scale_place = vec_place(pp.scale_mode, mm.scale_arg[15:0], n_index, m_index, lane_is_n,
                            tile_rows, tile_lanes);
    rotary      = !is_post && seg.rotary;
    use_cmb     = (pp.combine != COMB_NONE);

    rec                = '0;
    rec.id             = cmd_id_r;
    rec.post           = is_post;
    rec.last           = tile_last || (is_post && (abort_seen_r || i_abort));
    rec.desc.tag       = cmd_r.tag;
    rec.desc.last_tile = rec.last;
    rec.desc.fmt       = is_post ? post.out_fmt : mm.out_fmt;
    rec.desc.masked    = is_post ? post.out_masked : mm.out_masked;
    rec.desc.out_addr  = out_tile_r;
    rec.desc.rows      = tile_rows;
    rec.desc.lanes     = tile_lanes;
    rec.in_fi32        = is_post && post.in_fi32;
    rec.in_masked      = is_post && post.in_masked;
    rec.negate         = pp.bias_negate;
    rec.bias           = '{mode: pp.bias_mode, by_lane: bias_place.by_lane,
                           offset: bias_place.offset, imm: mm.bias_arg};
    rec.scale          = '{mode: pp.scale_mode, by_lane: scale_place.by_lane,
                           offset: scale_place.offset, imm: mm.scale_arg};
    rec.combine        = pp.combine;
    rec.rotary         = rotary;
    rec.func           = is_post ? post.func : mm.func;

    job.post      = is_post;
    job.in_fi32   = is_post && post.in_fi32;
    job.in_addr   = in_tile_r;
    job.cmb       = use_cmb;
    job.cmb_addr  = cmb_tile_r;
    job.rotary    = rotary;
    job.cos_addr  = gaddr_t'(mm.aux_a + rot_tile_r);
    job.sin_addr  = gaddr_t'(mm.aux_b + rot_tile_r);
    job.rot_row   = row_idx_t'(mm.init_a[BLOCK_W-1:0]);
    job.rot_pitch = gaddr_t'(mm.init_b);
    job.rows      = tile_rows;
  end

  // ==========================================================================
  // Record slots
  // ==========================================================================
  logic [HDR_READS-1:0] hdr_mask_r;
  logic                 hdr_slot_r;
  gaddr_t               hdr_bias_r;
  gaddr_t               hdr_scale_r;
  logic [HDR_READS-1:0] new_mask;
  logic [1:0]           rec_count_r;
  logic                 wr_slot_r;
  logic                 rd_slot_r;
  tile_rec_t            slot_rec_r   [2];
  // Bias and rescale words are held apart, each under 4,096 bits of flops
  word_t                bias_words_r [2] [VEC_WORDS];
  word_t                scale_words_r[2] [VEC_WORDS];
  pend_t                slot_pend_r  [2];
  logic       [1:0]     slot_issued_r;
  logic                 job_ready;
  logic                 build;
  logic                 hdr_load;
  logic                 rsp_hdr;
  rd_tag_t              rsp_tag;

  always_comb begin
    for (int w = 0; w < VEC_WORDS; w++) begin
      new_mask[w]             = row_cnt_t'(w) < bias_place.words;
      new_mask[VEC_WORDS + w] = row_cnt_t'(w) < scale_place.words;
    end
  end

  assign build = cmd_active_r && !setup_r && (hdr_mask_r == '0) && (rec_count_r != 2'd2) &&
                 job_ready && !close_here;

  always_ff @(posedge i_clk) begin
    if (build) begin
      slot_rec_r[wr_slot_r] <= rec;
      hdr_slot_r            <= wr_slot_r;
      hdr_bias_r            <= bias_place.word0;
      hdr_scale_r           <= scale_place.word0;
    end
    if (rsp_hdr) begin
      if (32'(rsp_tag.index) < VEC_WORDS) begin
        bias_words_r[rsp_tag.sel][VWORD_W'(rsp_tag.index)] <= i_rd_rsp.data;
      end else begin
        scale_words_r[rsp_tag.sel][VWORD_W'(32'(rsp_tag.index) - VEC_WORDS)] <= i_rd_rsp.data;
      end
    end
  end

  // Lowest header read still to issue
  logic [HDR_IDX_W-1:0] hdr_index;
  gaddr_t               hdr_addr;
  logic [HDR_READS-1:0] hdr_left;

  always_comb begin
    hdr_index = '0;
    for (int w = HDR_READS - 1; w >= 0; w--) begin
      if (hdr_mask_r[w]) begin
        hdr_index = HDR_IDX_W'(w);
      end
    end
    hdr_addr = (32'(hdr_index) < VEC_WORDS) ? hdr_bias_r + gaddr_t'(hdr_index)
                                             : hdr_scale_r + gaddr_t'(hdr_index) -
                                               gaddr_t'(VEC_WORDS);
    hdr_left = hdr_mask_r & ~(HDR_READS'(1) << hdr_index);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_mask_r    <= '0;
      rec_count_r   <= '0;
      wr_slot_r     <= 1'b0;
      rd_slot_r     <= 1'b0;
      slot_issued_r <= '0;
      slot_pend_r   <= '{default: '0};
    end else begin
      if (build) begin
        hdr_mask_r               <= new_mask;
        wr_slot_r                <= !wr_slot_r;
        slot_issued_r[wr_slot_r] <= (new_mask == '0);
      end else if (hdr_load) begin
        hdr_mask_r <= hdr_left;
        if (hdr_left == '0) begin
          slot_issued_r[hdr_slot_r] <= 1'b1;
        end
      end
      if (i_rec_pop) begin
        rd_slot_r                <= !rd_slot_r;
        slot_issued_r[rd_slot_r] <= 1'b0;
      end
      rec_count_r <= rec_count_r + 2'(build) - 2'(i_rec_pop);
      for (int s = 0; s < 2; s++) begin
        slot_pend_r[s] <= slot_pend_r[s] + pend_t'(hdr_load && hdr_slot_r == 1'(s)) -
                          pend_t'(rsp_hdr && rsp_tag.sel == 1'(s));
      end
    end
  end

  assign o_rec_valid = (rec_count_r != '0) && slot_issued_r[rd_slot_r] &&
                       (slot_pend_r[rd_slot_r] == '0);
  assign o_rec       = slot_rec_r[rd_slot_r];

  for (genvar w = 0; w < VEC_WORDS; w++) begin : g_rec_word
    assign o_rec_words[w]           = bias_words_r[rd_slot_r][w];
    assign o_rec_words[VEC_WORDS+w] = scale_words_r[rd_slot_r][w];
  end

  // ==========================================================================
  // Walker
  // ==========================================================================
  // The setup cycle forms the offset of the first cos and sin tile group.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_active_r <= 1'b0;
      setup_r      <= 1'b0;
      abort_seen_r <= 1'b0;
      cmd_id_r     <= '0;
    end else begin
      setup_r <= take;
      if (take) begin
        cmd_active_r <= 1'b1;
        abort_seen_r <= i_abort;
        cmd_id_r     <= cmd_id_r + cmd_id_t'(1);
      end else begin
        if (i_abort && cmd_active_r) begin
          abort_seen_r <= 1'b1;
        end
        if (close_here || (build && rec.last)) begin
          cmd_active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      cmd_r <= i_cmd;
    end
    if (setup_r) begin
      seg_r       <= '0;
      gi_r        <= '0;
      gj_r        <= '0;
      nofs_r      <= '0;
      out_row_r   <= gaddr_t'(is_post ? post.out_base : mm.seg[0].out_base);
      out_tile_r  <= gaddr_t'(is_post ? post.out_base : mm.seg[0].out_base);
      cmb_row_r   <= gaddr_t'(mm.aux_a);
      cmb_tile_r  <= gaddr_t'(mm.aux_a);
      in_row_r    <= gaddr_t'(post.in_base);
      in_tile_r   <= gaddr_t'(post.in_base);
      rot_first_r <= vidx_t'((mm.init_a >> BLOCK_W) * mm.init_b);
      rot_row_r   <= vidx_t'((mm.init_a >> BLOCK_W) * mm.init_b);
      rot_tile_r  <= vidx_t'((mm.init_a >> BLOCK_W) * mm.init_b);
    end else if (build) begin
      if (!gj_end) begin
        gj_r       <= gj_r + group_t'(1);
        out_tile_r <= out_tile_r + gaddr_t'(is_post ? post.out_pitch_k : mm.out_pitch_k);
        cmb_tile_r <= cmb_tile_r + gaddr_t'(is_post ? post.out_pitch_k : mm.out_pitch_k);
        in_tile_r  <= in_tile_r + gaddr_t'(post.in_pitch_k);
        rot_tile_r <= rot_tile_r + vidx_t'(BLOCK + 1);
      end else if (!gi_end) begin
        gj_r       <= '0;
        gi_r       <= gi_r + group_t'(1);
        out_row_r  <= out_row_r + gaddr_t'(is_post ? post.out_pitch_g : mm.out_pitch_g);
        out_tile_r <= out_row_r + gaddr_t'(is_post ? post.out_pitch_g : mm.out_pitch_g);
        cmb_row_r  <= cmb_row_r + gaddr_t'(is_post ? post.out_pitch_g : mm.out_pitch_g);
        cmb_tile_r <= cmb_row_r + gaddr_t'(is_post ? post.out_pitch_g : mm.out_pitch_g);
        in_row_r   <= in_row_r + gaddr_t'(post.in_pitch_g);
        in_tile_r  <= in_row_r + gaddr_t'(post.in_pitch_g);
        rot_row_r  <= rot_row_r + vidx_t'(mm.init_b);
        rot_tile_r <= rot_row_r + vidx_t'(mm.init_b);
      end else begin
        // Next segment: its own output base, N counted on
        seg_r      <= seg_r + 2'd1;
        gi_r       <= '0;
        gj_r       <= '0;
        nofs_r     <= nofs_r + vidx_t'(seg.n);
        out_row_r  <= seg_next_base;
        out_tile_r <= seg_next_base;
        cmb_row_r  <= gaddr_t'(mm.aux_a);
        cmb_tile_r <= gaddr_t'(mm.aux_a);
        rot_row_r  <= rot_first_r;
        rot_tile_r <= rot_first_r;
      end
    end
  end

  // ==========================================================================
  // Row jobs
  // ==========================================================================
  logic     job_push;
  logic     job_valid;
  row_job_t job_head;
  logic     job_pop;
  logic [1:0] job_count;

  assign job_push = build && (is_post || use_cmb || rotary);

  cpr_fifo #(
    .WIDTH($bits(row_job_t)),
    .DEPTH(2)
  ) u_jobs (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(job_push),
    .o_push_ready(job_ready),
    .i_push_data (job),
    .o_pop_valid (job_valid),
    .i_pop_ready (job_pop),
    .o_pop_data  (job_head),
    .o_count     (job_count)
  );

  // ==========================================================================
  // Row walker
  // ==========================================================================
  // The reads of one row go out in step order: the input exponent word, the
  // input words, the auxiliary exponent words and the auxiliary row words.
  // Exponent words land in latches, and each row word enters its stream
  // with its exponent byte.
  logic                 row_active_r;
  // The cos and sin fields of a job load their own registers
  /* verilator lint_off UNUSEDSIGNAL */
  row_job_t             job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  row_cnt_t             row_r;
  row_idx_t             rot_pos_r;
  gaddr_t               cos_r;
  gaddr_t               sin_r;
  logic [ROW_STEPS-1:0] done_r;
  logic [ROW_STEPS-1:0] steps;
  logic [ROW_STEPS-1:0] left;
  step_t                step;
  logic                 step_any;
  gaddr_t               step_addr;
  rd_tag_t              step_tag;
  logic                 step_in;
  logic                 step_aux;
  logic                 step_ok;
  logic                 row_load;
  logic                 row_done;
  logic                 new_group;
  logic [IN_CNT_W-1:0]  in_reserved_r;
  logic [AUX_CNT_W-1:0] aux_reserved_r;

  always_comb begin
    new_group = (row_r == '0) || (rot_pos_r == '0);
    steps     = '0;
    steps[STEP_IN_EXP] = job_r.post && !job_r.in_fi32 && (row_r == '0);
    for (int w = 0; w < FI32_ROW_WORDS; w++) begin
      steps[STEP_IN_WORD+w] = job_r.post && (job_r.in_fi32 || w == 0);
    end
    steps[STEP_AUX_EXP]     = (job_r.cmb && row_r == '0) || (job_r.rotary && new_group);
    steps[STEP_AUX_EXP + 1] = job_r.rotary && new_group;
    steps[STEP_AUX_ROW]     = job_r.cmb || job_r.rotary;
    steps[STEP_AUX_ROW + 1] = job_r.rotary;
    left = steps & ~done_r;

    step     = '0;
    step_any = 1'b0;
    for (int s = ROW_STEPS - 1; s >= 0; s--) begin
      if (left[s]) begin
        step     = step_t'(s);
        step_any = 1'b1;
      end
    end

    step_tag       = '0;
    step_in        = 1'b0;
    step_aux       = 1'b0;
    step_addr      = '0;
    if (32'(step) == STEP_IN_EXP) begin
      step_tag.dest   = DEST_IN;
      step_tag.is_exp = 1'b1;
      step_addr       = job_r.in_addr;
    end else if (32'(step) < STEP_AUX_EXP) begin
      step_tag.dest  = DEST_IN;
      step_tag.index = TAG_IDX_W'(row_r);
      step_in        = 1'b1;
      step_addr      = job_r.in_fi32 ?
          job_r.in_addr + (gaddr_t'(row_r) * gaddr_t'(FI32_ROW_WORDS)) +
          gaddr_t'(32'(step) - STEP_IN_WORD) :
          job_r.in_addr + gaddr_t'(1) + gaddr_t'(row_r);
    end else if (32'(step) < STEP_AUX_ROW) begin
      step_tag.dest   = DEST_AUX;
      step_tag.is_exp = 1'b1;
      step_tag.sel    = (32'(step) == STEP_AUX_EXP + 1);
      step_addr       = step_tag.sel ? sin_r : (job_r.cmb ? job_r.cmb_addr : cos_r);
    end else begin
      step_tag.dest  = DEST_AUX;
      step_tag.sel   = (32'(step) == STEP_AUX_ROW + 1);
      step_tag.index = TAG_IDX_W'(job_r.cmb ? row_idx_t'(row_r) : rot_pos_r);
      step_aux       = 1'b1;
      if (job_r.cmb) begin
        step_addr = job_r.cmb_addr + gaddr_t'(1) + gaddr_t'(row_r);
      end else begin
        step_addr = (step_tag.sel ? sin_r : cos_r) + gaddr_t'(1) + gaddr_t'(rot_pos_r);
      end
    end

    step_ok = row_active_r && step_any &&
              (!step_in || in_reserved_r < IN_CNT_W'(IN_FIFO_DEPTH)) &&
              (!step_aux || aux_reserved_r < AUX_CNT_W'(AUX_FIFO_DEPTH));
    row_done = row_load && ((left & ~(ROW_STEPS'(1) << step)) == '0);
  end

  assign job_pop = !row_active_r && job_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r <= 1'b0;
      done_r       <= '0;
    end else begin
      if (job_pop) begin
        row_active_r <= 1'b1;
        done_r       <= '0;
      end else if (row_done) begin
        done_r <= '0;
        if (row_r + row_cnt_t'(1) == job_r.rows) begin
          row_active_r <= 1'b0;
        end
      end else if (row_load) begin
        done_r[step] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) begin
      job_r     <= job_head;
      row_r     <= '0;
      rot_pos_r <= job_head.rot_row;
      cos_r     <= job_head.cos_addr;
      sin_r     <= job_head.sin_addr;
    end else if (row_done) begin
      row_r     <= row_r + row_cnt_t'(1);
      rot_pos_r <= rot_pos_r + row_idx_t'(1);
      if (rot_pos_r == row_idx_t'(BLOCK - 1)) begin
        cos_r <= cos_r + job_r.rot_pitch;
        sin_r <= sin_r + job_r.rot_pitch;
      end
    end
  end

  // ==========================================================================
  // Read request
  // ==========================================================================
  // Header and row reads share the port round robin, so that the vector
  // words of the next tile arrive while the rows of this one still flow.
  logic    req_valid_r;
  gaddr_t  req_addr_r;
  logic    req_free;
  flight_t flight_r;
  logic    flight_ok;
  logic    pick_row;
  logic    last_row_r;
  logic    load;
  rd_tag_t load_tag;
  logic    tag_ready;
  logic    tag_valid;
  logic [FLIGHT_W-1:0] tag_count;

  assign req_free  = !req_valid_r || i_rd_ready;
  assign flight_ok = flight_r < flight_t'(RD_FLIGHT);
  assign pick_row  = step_ok && (hdr_mask_r == '0 || !last_row_r);
  assign load      = req_free && flight_ok && ((hdr_mask_r != '0) || step_ok);
  assign hdr_load  = load && !pick_row;
  assign row_load  = load && pick_row;

  always_comb begin
    load_tag       = '0;
    load_tag.dest  = DEST_HDR;
    load_tag.sel   = hdr_slot_r;
    load_tag.index = TAG_IDX_W'(hdr_index);
    if (pick_row) begin
      load_tag = step_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      last_row_r  <= 1'b0;
      flight_r    <= '0;
    end else begin
      if (req_free) begin
        req_valid_r <= load;
      end
      if (load) begin
        last_row_r <= pick_row;
      end
      flight_r <= flight_r + flight_t'(load) - flight_t'(i_rd_rsp.valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      req_addr_r <= pick_row ? step_addr : hdr_addr;
    end
  end

  assign o_rd_req = '{valid: req_valid_r, addr: req_addr_r};

  cpr_fifo #(
    .WIDTH($bits(rd_tag_t)),
    .DEPTH(RD_FLIGHT)
  ) u_tags (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(load),
    .o_push_ready(tag_ready),
    .i_push_data (load_tag),
    .o_pop_valid (tag_valid),
    .i_pop_ready (i_rd_rsp.valid),
    .o_pop_data  (rsp_tag),
    .o_count     (tag_count)
  );

  // ==========================================================================
  // Responses
  // ==========================================================================
  word_t   in_exp_r;
  word_t   aux_exp_r[2];
  logic    in_push;
  logic    aux_push;
  stream_t in_entry;
  stream_t aux_entry;

  assign rsp_hdr  = i_rd_rsp.valid && rsp_tag.dest == DEST_HDR;
  assign in_push  = i_rd_rsp.valid && rsp_tag.dest == DEST_IN && !rsp_tag.is_exp;
  assign aux_push = i_rd_rsp.valid && rsp_tag.dest == DEST_AUX && !rsp_tag.is_exp;

  always_ff @(posedge i_clk) begin
    if (i_rd_rsp.valid && rsp_tag.is_exp) begin
      if (rsp_tag.dest == DEST_IN) begin
        in_exp_r <= i_rd_rsp.data;
      end else begin
        aux_exp_r[rsp_tag.sel] <= i_rd_rsp.data;
      end
    end
  end

  assign in_entry  = '{exp: in_exp_r[rsp_tag.index[BLOCK_W-1:0]*EXP_W+:EXP_W],
                       word: i_rd_rsp.data};
  assign aux_entry = '{exp: aux_exp_r[rsp_tag.sel][rsp_tag.index[BLOCK_W-1:0]*EXP_W+:EXP_W],
                       word: i_rd_rsp.data};

  cpr_ppa_stream #(
    .WIDTH($bits(stream_t)),
    .DEPTH(IN_FIFO_DEPTH),
    .POP  (IN_BEAT_WORDS)
  ) u_in (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (1'b0),
    .i_push     (in_push),
    .i_push_data(in_entry),
    .i_pop_count(i_in_pop),
    .o_head     (o_in_head),
    .o_count    (o_in_count)
  );

  cpr_ppa_stream #(
    .WIDTH($bits(stream_t)),
    .DEPTH(AUX_FIFO_DEPTH),
    .POP  (2)
  ) u_aux (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (1'b0),
    .i_push     (aux_push),
    .i_push_data(aux_entry),
    .i_pop_count(i_aux_pop),
    .o_head     (o_aux_head),
    .o_count    (o_aux_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_reserved_r  <= '0;
      aux_reserved_r <= '0;
    end else begin
      in_reserved_r  <= in_reserved_r + IN_CNT_W'(row_load && step_in) - IN_CNT_W'(i_in_pop);
      aux_reserved_r <= aux_reserved_r + AUX_CNT_W'(row_load && step_aux) -
                        AUX_CNT_W'(i_aux_pop);
    end
  end

  assign o_busy = cmd_active_r || (rec_count_r != '0) || row_active_r || job_valid ||
                  req_valid_r || (flight_r != '0) || (in_reserved_r != '0) ||
                  (aux_reserved_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> tag_ready);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp.valid |-> tag_valid);

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && !i_rd_ready |=> o_rd_req.valid && $stable(o_rd_req.addr));

  a_rec_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_pop |-> o_rec_valid);

  a_rd_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_rd_ready, i_rd_rsp.valid}));

  a_job_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_count <= 2'd2 &&
                   tag_count <= FLIGHT_W'(RD_FLIGHT));

  // Rotary runs only on segments with IN1 stationary
  a_rotary_in1_stat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    build && !is_post |-> !(seg.rotary && seg.in0_stationary));

endmodule
