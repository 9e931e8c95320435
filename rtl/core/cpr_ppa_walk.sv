// ============================================================================
// cpr_ppa_walk.sv  PPA tile walker: tile records and row jobs
// ============================================================================
module cpr_ppa_walk
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_ppa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_abort,

  // Commands in issue order
  input  logic     i_cmd_valid,
  input  ppa_cmd_t i_cmd,
  output logic     o_cmd_pop,

  // A TMATMUL closed by the MPA before its last tile
  input logic    i_close,
  input cmd_id_t i_close_id,

  // Next tile, taken by i_build
  output logic       o_tile_valid,
  output tile_rec_t  o_rec,
  output vec_place_t o_bias_place,
  output vec_place_t o_scale_place,
  output row_job_t   o_job,
  output logic       o_job_need,
  input  logic       i_build,

  output logic o_busy
);

  // ==========================================================================
  // Types
  // ==========================================================================
  localparam int unsigned GROUP_W = ROWS_W;
  localparam int unsigned FI32_SHIFT = $clog2(FI32_PER_WORD);

  // Row counts of a command (m, n and the POST rows) reach MAX_ROWS
  typedef logic [ROWS_W-1:0] count_t;
  typedef logic [GROUP_W-1:0] group_t;

  // Groups of BLOCK rows along one side of a segment
  typedef struct packed {
    tile_pos_t last;
    row_idx_t  tail;
  } extent_t;

  // Segment geometry, loaded with the segment
  typedef struct packed {
    extent_t rows;
    extent_t lanes;
    logic    lane_is_n;
  } geom_t;

  function automatic extent_t count_extent(count_t count);
    return '{last: tile_pos_t'((count - count_t'(1)) >> BLOCK_W), tail: row_idx_t'(count)};
  endfunction

  // Rows of the last group, from the count's low bits
  function automatic row_cnt_t tail_rows(row_idx_t tail);
    return (tail == '0) ? row_cnt_t'(BLOCK) : row_cnt_t'(tail);
  endfunction

  // Placement of a tile's slice of an FI32 vector
  function automatic vec_place_t vec_place(vec_mode_e mode, gaddr_t base, vidx_t n_index,
                                           vidx_t m_index, logic lane_is_n, row_cnt_t rows,
                                           row_cnt_t lanes);
    vec_place_t place;
    vidx_t      first;
    row_cnt_t   count;
    vidx_t      span;
    place.by_lane = (mode == VEC_N) ? lane_is_n : !lane_is_n;
    first         = (mode == VEC_N) ? n_index : m_index;
    count         = place.by_lane ? lanes : rows;
    place.offset  = vofs_t'(first & vidx_t'(FI32_PER_WORD - 1));
    place.word0   = base + gaddr_t'(first >> FI32_SHIFT);
    span          = vidx_t'(place.offset) + vidx_t'(count) - vidx_t'(1);
    place.words   = row_cnt_t'(span >> FI32_SHIFT) + row_cnt_t'(1);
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

  seg_idx_t   seg_r;
  // Segment views leave the fields of the MPA unread
  /* verilator lint_off UNUSEDSIGNAL */
  mm_seg_t    seg_next;
  mm_seg_t    seg_load;
  /* verilator lint_on UNUSEDSIGNAL */
  gaddr_t     seg_next_base;
  geom_t      geom_nxt;
  geom_t      geom_r;

  // The segment after seg_r, read with constant indices so that no read
  // passes the three segments (the decoder rejects nseg_m1 = 3)
  always_comb begin
    case (seg_r)
      seg_idx_t'(0): seg_next = mm.seg[1];
      default:       seg_next = mm.seg[2];
    endcase
  end
  assign seg_next_base = gaddr_t'(seg_next.out_base);

  // Geometry of the segment that the walker enters next. The tile limits
  // are decoded here, a cycle ahead of the tiles that read them.
  always_comb begin
    seg_load = setup_r ? mm.seg[0] : seg_next;
    if (is_post) begin
      geom_nxt.rows      = count_extent(post.rows);
      geom_nxt.lanes     = count_extent(count_t'(post.blocks) << BLOCK_W);
      geom_nxt.lane_is_n = 1'b1;
    end else begin
      geom_nxt.rows      = count_extent(seg_load.in0_stationary ? seg_load.n : mm.m);
      geom_nxt.lanes     = count_extent(seg_load.in0_stationary ? mm.m : seg_load.n);
      geom_nxt.lane_is_n = !seg_load.in0_stationary;
    end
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
  assign is_post = (mm.opcode == OP_POST);
  always_comb begin
    case (seg_r)
      seg_idx_t'(0): seg = mm.seg[0];
      seg_idx_t'(1): seg = mm.seg[1];
      default:       seg = mm.seg[2];
    endcase
  end
  assign pp      = is_post ? post.pp : mm.pp;

  assign take       = !cmd_active_r && i_cmd_valid;
  assign o_cmd_pop  = take;
  assign close_here = i_close && (i_close_id == cmd_id_r) && cmd_active_r;

  // ==========================================================================
  // Tile geometry
  // ==========================================================================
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
    gi_end     = (gi_r == group_t'(geom_r.rows.last));
    gj_end     = (gj_r == group_t'(geom_r.lanes.last));
    seg_end    = is_post || (seg_r == mm.nseg_m1);
    tile_rows  = gi_end ? tail_rows(geom_r.rows.tail) : row_cnt_t'(BLOCK);
    tile_lanes = gj_end ? tail_rows(geom_r.lanes.tail) : row_cnt_t'(BLOCK);
    tile_last  = gi_end && gj_end && seg_end;

    // Index of the first row and lane of the tile along N and M
    lane_is_n  = geom_r.lane_is_n;
    row_index  = vidx_t'(gi_r) << BLOCK_W;
    lane_index = vidx_t'(gj_r) << BLOCK_W;
    n_index    = nofs_r + (lane_is_n ? lane_index : row_index);
    m_index    = lane_is_n ? row_index : lane_index;

    bias_place  = vec_place(pp.bias_mode, gaddr_t'(mm.bias_arg), n_index, m_index, lane_is_n,
                            tile_rows, tile_lanes);
    scale_place = vec_place(pp.scale_mode, gaddr_t'(mm.scale_arg), n_index, m_index, lane_is_n,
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
    rec.in_fp8         = is_post && post.in_fp8;
    rec.in_masked      = is_post && post.in_masked;
    rec.negate         = pp.bias_negate;
    rec.bias           = '{mode: pp.bias_mode, by_lane: bias_place.by_lane,
                           offset: bias_place.offset, imm: mm.bias_arg};
    rec.scale          = '{mode: pp.scale_mode, by_lane: scale_place.by_lane,
                           offset: scale_place.offset, imm: mm.scale_arg};
    rec.combine        = pp.combine;
    rec.comb_fp8       = pp.comb_fp8;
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
        if (close_here || (i_build && rec.last)) begin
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
      geom_r      <= geom_nxt;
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
    end else if (i_build) begin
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
        geom_r     <= geom_nxt;
        seg_r      <= seg_r + seg_idx_t'(1);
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
  // Outputs
  // ==========================================================================
  assign o_tile_valid  = cmd_active_r && !setup_r && !close_here;
  assign o_rec         = rec;
  assign o_bias_place  = bias_place;
  assign o_scale_place = scale_place;
  assign o_job         = job;
  assign o_job_need    = is_post || use_cmb || rotary;
  assign o_busy        = cmd_active_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_build_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_build |-> o_tile_valid);

  // The decoder rejects both input formats together, and the MXFP8 flag
  // of the combine tensor without combine or with rotary
  a_in_one_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_build |-> !(o_rec.in_fi32 && o_rec.in_fp8));

  a_comb_fp8_combine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_build && o_rec.comb_fp8 |-> o_rec.combine != COMB_NONE && !o_rec.rotary);

  // Rotary runs only on segments with IN1 stationary
  a_rotary_in1_stat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_build && !is_post |-> !(seg.rotary && seg.in0_stationary));

endmodule
