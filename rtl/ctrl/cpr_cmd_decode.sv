// ============================================================================
// cpr_cmd_decode.sv  Command checks and gbuf region sets
// ============================================================================
module cpr_cmd_decode
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_cmd_decode_pkg::*;
#(
  parameter int unsigned META_W = 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Command in
  input  logic                  i_valid,
  output logic                  o_ready,
  input  cmd_raw_t              i_cmd,
  input  logic                  i_first,
  input  logic     [META_W-1:0] i_meta,

  // Decoded command out
  output logic                     o_valid,
  input  logic                     i_ready,
  output cmd_raw_t                 o_cmd,
  output logic                     o_first,
  output logic        [META_W-1:0] o_meta,
  output logic                     o_malformed,
  output logic                     o_unsupported,
  output region_set_t              o_rd_regions,
  output region_set_t              o_wr_regions
);

  // ==========================================================================
  // Pipeline control
  // ==========================================================================
  logic a_valid_r;
  logic p_valid_r;
  logic b_valid_r;
  logic c_valid_r;
  logic a_ready;
  logic p_ready;
  logic b_ready;
  logic c_ready;
  logic a_load;
  logic p_load;
  logic b_load;
  logic c_load;

  assign c_ready = !c_valid_r || i_ready;
  assign b_ready = !b_valid_r || c_ready;
  assign p_ready = !p_valid_r || b_ready;
  assign a_ready = !a_valid_r || p_ready;
  assign o_ready = a_ready;

  assign a_load  = i_valid && a_ready;
  assign p_load  = a_valid_r && p_ready;
  assign b_load  = p_valid_r && b_ready;
  assign c_load  = b_valid_r && c_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      p_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      if (a_ready) begin
        a_valid_r <= i_valid;
      end
      if (p_ready) begin
        p_valid_r <= a_valid_r;
      end
      if (b_ready) begin
        b_valid_r <= p_valid_r;
      end
      if (c_ready) begin
        c_valid_r <= b_valid_r;
      end
    end
  end

  // ==========================================================================
  // Stage A: fields and codes
  // ==========================================================================
  // Each class view leaves the opcode and the fields that need no check unread
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_job_t    job;
  cmd_fence_t  fence;
  cmd_sync_t   sync;
  cmd_dma_t    dma;
  cmd_post_t   post;
  cmd_reduce_t red;
  cmd_tmu_t    tmu;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job   = cmd_job_t'(i_cmd);
  assign fence = cmd_fence_t'(i_cmd);
  assign sync  = cmd_sync_t'(i_cmd);
  assign dma   = cmd_dma_t'(i_cmd);
  assign post  = cmd_post_t'(i_cmd);
  assign red   = cmd_reduce_t'(i_cmd);
  assign tmu   = cmd_tmu_t'(i_cmd);

  span_t        span        [NUM_SPANS];
  logic         field_bad;
  logic         unsupported;
  logic         tmu_disjoint;
  logic         table_rd;
  logic         table_wr;

  // TMATMUL class
  logic  mm_bad;
  logic  mm_table_rd;
  span_t mm_span    [NUM_SPANS];

  cpr_cmd_decode_mm u_mm (
    .i_cmd       (i_cmd),
    .o_field_bad (mm_bad),
    .o_table_rd  (mm_table_rd),
    .o_span      (mm_span)
  );

  always_comb begin
    logic  [SPAN_W-1:0] dma_row_words;
    logic  [SPAN_W-1:0] tmu_src_size;
    logic  [SPAN_W-1:0] tmu_dst_size;
    logic  [SPAN_W-1:0] tmu_rows;
    tile_e        in_tile;

    for (int i = 0; i < NUM_SPANS; i++) begin
      span[i] = '0;
    end
    field_bad     = 1'b0;
    unsupported   = 1'b0;
    tmu_disjoint  = 1'b0;
    table_rd      = 1'b0;
    table_wr      = 1'b0;
    in_tile       = TILE_MX8;

    dma_row_words = (dma.row_bytes >> WORD_OFS_W) + SPAN_W'(|dma.row_bytes[WORD_OFS_W-1:0]);
    tmu_rows      = SPAN_W'(tmu.rows);

    case (i_cmd[7:0])
      // ------------------------------------------------------------------
      OP_JOB: begin
        field_bad = (|job.rsvd_hi) || (|job.rsvd1) || (|job.rsvd0) || (job.length == '0) ||
                    !i_first;
      end

      // ------------------------------------------------------------------
      OP_FENCE: begin
        field_bad = (|fence.rsvd_hi) || (|fence.rsvd1) || (|fence.rsvd0);
      end

      // ------------------------------------------------------------------
      OP_SYNC: begin
        field_bad = (|sync.rsvd_hi) || (|sync.rsvd2) || (|sync.rsvd1) || (|sync.rsvd1b) ||
                    (|sync.rsvd0) || (sync.wait_not_signal && (sync.peer != '0));
      end

      // ------------------------------------------------------------------
      OP_DMA: begin
        field_bad = (|dma.rsvd_hi) || (|dma.rsvd4) || (|dma.rsvd3) || (|dma.rsvd2) ||
                    (|dma.rsvd0) || (dma.row_bytes == '0) || (dma.count1 == '0) ||
                    (dma.count2 == '0);
        span[SPAN_IN0] = '{
          rd: dma.store,
          wr: !dma.store,
          base: dma.gbuf_addr,
          count_a_m1: dma.count2 - SPAN_W'(1),
          pitch_a: dma.gbuf_stride2,
          count_b_m1: dma.count1 - SPAN_W'(1),
          pitch_b: dma.gbuf_stride1,
          size: dma_row_words
        };
      end

      // ------------------------------------------------------------------
      OP_TMATMUL: begin
        field_bad = mm_bad;
        table_rd  = mm_table_rd;
        span      = mm_span;
      end

      // ------------------------------------------------------------------
      OP_POST: begin
        in_tile = post.in_fi32 ? TILE_FI32 : TILE_MX8;
        field_bad = (|post.rsvd_mid) || (|post.rsvd0) || core_bad(post.core) ||
          (post.func > FUNC_SILU);
        if (post.table_load) begin
          // A table load writes nothing, so it names no output
          field_bad = field_bad || (post.core != 1'b0) || (post.func == FUNC_NONE) ||
            (post.out_fmt != OUT_NONE) || addr_bad(post.in_base);
          table_wr = 1'b1;
          span[SPAN_IN0] = '{
            rd: 1'b1,
            wr: 1'b0,
            base: post.in_base,
            count_a_m1: '0,
            pitch_a: '0,
            count_b_m1: '0,
            pitch_b: '0,
            size: load_words(post.func)
          };
        end else begin
          // A POST without an output has no effect and is malformed
          field_bad = field_bad || (post.out_fmt == OUT_NONE) || (post.in_fi32 && post.in_fp8) ||
                      comb_fp8_bad(post.pp.comb_fp8, post.pp.combine) ||
                      (post.pp.combine == combine_e'(2'd3)) || rows_bad(
            SPAN_W'(post.rows)
          ) || blocks_bad(
            SPAN_W'(post.blocks)
          ) || vec_bad(
            post.pp.bias_mode, post.bias_arg
          ) || vec_bad(
            post.pp.scale_mode, post.scale_arg
          ) || ((post.pp.combine != COMB_NONE) && addr_bad(
            post.aux_a
          )) || pitch_bad(
            SPAN_W'(post.rows), SPAN_W'(post.blocks), post.in_pitch_g, post.in_pitch_k, in_tile
          ) || ((post.out_fmt != OUT_NONE) && pitch_bad(
            SPAN_W'(post.rows),
            SPAN_W'(post.blocks),
            post.out_pitch_g,
            post.out_pitch_k,
            out_tile(
              post.out_fmt)
          ));
          table_rd = post.func != FUNC_NONE;
          span[SPAN_IN0] = tensor_span(
            1'b1,
            1'b0,
            post.in_base,
            SPAN_W'(post.rows),
            SPAN_W'(post.blocks),
            post.in_pitch_g,
            post.in_pitch_k,
            in_tile
          );
          span[SPAN_BIAS] = vec_span(post.pp.bias_mode, post.bias_arg[15:0],
                                     SPAN_W'(post.blocks) << BLOCK_W, SPAN_W'(post.rows));
          span[SPAN_SCALE] = vec_span(post.pp.scale_mode, post.scale_arg[15:0],
                                      SPAN_W'(post.blocks) << BLOCK_W, SPAN_W'(post.rows));
          span[SPAN_AUX] = tensor_span(
            post.pp.combine != COMB_NONE,
            1'b0,
            post.aux_a,
            SPAN_W'(post.rows),
            SPAN_W'(post.blocks),
            post.out_pitch_g,
            post.out_pitch_k,
            TILE_MX8
          );
          span[SPAN_OUT0] = tensor_span(
            1'b0,
            post.out_fmt != OUT_NONE,
            post.out_base,
            SPAN_W'(post.rows),
            SPAN_W'(post.blocks),
            post.out_pitch_g,
            post.out_pitch_k,
            out_tile(
              post.out_fmt)
          );
        end
      end

      // ------------------------------------------------------------------
      OP_REDUCE: begin
        in_tile = red.in_fi32 ? TILE_FI32 : TILE_MX8;
        field_bad = (|red.rsvd_hi) || (|red.rsvd1b) || (|red.rsvd1a) || (|red.rsvd0) ||
          (|red.rsvd0b) || (red.in_fi32 && red.in_fp8) ||
          core_bad(red.core) || (red.kind == reduce_e'(2'd3)) ||
          (red.in_fi32 && (red.kind != RED_MAX)) || rows_bad(SPAN_W'(red.rows)) ||
          blocks_bad(SPAN_W'(red.blocks)) ||
          pitch_bad(SPAN_W'(red.rows), SPAN_W'(red.blocks), red.in_pitch_g, red.in_pitch_k, in_tile);
        span[SPAN_IN0] = tensor_span(
          1'b1,
          1'b0,
          red.in_base,
          SPAN_W'(red.rows),
          SPAN_W'(red.blocks),
          red.in_pitch_g,
          red.in_pitch_k,
          in_tile
        );
        span[SPAN_OUT0] = '{
          rd: 1'b0,
          wr: 1'b1,
          base: red.out_base,
          count_a_m1: '0,
          pitch_a: '0,
          count_b_m1: '0,
          pitch_b: '0,
          size: (SPAN_W'(red.rows) + SPAN_W'(FI32_PER_WORD - 1)) >> $clog2(FI32_PER_WORD)
        };
      end

      // ------------------------------------------------------------------
      OP_TMU: begin
        field_bad = (|tmu.rsvd_hi) || (|tmu.rsvd2) || (|tmu.rsvd1b) || (|tmu.rsvd0) ||
                    ((tmu.src_fp8 || tmu.dst_fp8) && (tmu.kind != TMU_APPEND)) ||
                    (tmu.kind == tmu_kind_e'(2'd3)) || (tmu_rows == '0) ||
                    (tmu_rows > SPAN_W'(BLOCK)) || (tmu.count1 == '0) || (tmu.count2 == '0);
        field_bad = field_bad || ((tmu.kind == TMU_ZERO) &&
                    ((tmu.src_base != '0) || (tmu.src_row != '0) ||
                     (tmu.src_stride1 != '0) || (tmu.src_stride2 != '0)));
        case (tmu.kind)
          TMU_APPEND: begin
            field_bad = field_bad || (SPAN_W'(tmu.src_row) >= SPAN_W'(BLOCK)) ||
                        (SPAN_W'(tmu.dst_row) >= SPAN_W'(BLOCK));
            tmu_src_size = SPAN_W'(tmu.src_row) + SPAN_W'(2);
            tmu_dst_size = tmu_rows + SPAN_W'(1);
          end
          default: begin
            field_bad = field_bad ||
                        ((tmu.kind == TMU_COPY) &&
                         (SPAN_W'(tmu.src_row) + tmu_rows > SPAN_W'(BLOCK))) ||
                        (SPAN_W'(tmu.dst_row) + tmu_rows > SPAN_W'(BLOCK));
            tmu_src_size = SPAN_W'(tmu.src_row) + tmu_rows + SPAN_W'(1);
            tmu_dst_size = SPAN_W'(tmu.dst_row) + tmu_rows + SPAN_W'(1);
          end
        endcase
        span[SPAN_IN0] = '{
          rd: tmu.kind != TMU_ZERO,
          wr: 1'b0,
          base: tmu.src_base,
          count_a_m1: tmu.count2 - SPAN_W'(1),
          pitch_a: tmu.src_stride2,
          count_b_m1: tmu.count1 - SPAN_W'(1),
          pitch_b: tmu.src_stride1,
          size: tmu_src_size
        };
        span[SPAN_OUT0] = '{
          rd: tmu.kind == TMU_APPEND,
          wr: 1'b1,
          base: tmu.dst_base,
          count_a_m1: tmu.count2 - SPAN_W'(1),
          pitch_a: tmu.dst_stride2,
          count_b_m1: tmu.count1 - SPAN_W'(1),
          pitch_b: tmu.dst_stride1,
          size: tmu_dst_size
        };
        tmu_disjoint = tmu.kind != TMU_ZERO;
      end

      // ------------------------------------------------------------------
      default: begin
        field_bad = 1'b1;
      end
    endcase
  end

  // Stage A registers
  // The command arrives straight from the buffer macro read, so the span
  // products wait for stage P.
  cmd_raw_t              a_cmd_r;
  logic                  a_first_r;
  logic     [META_W-1:0] a_meta_r;
  logic                  a_bad_r;
  logic                  a_unsup_r;
  logic                  a_disjoint_r;
  logic                  a_table_rd_r;
  logic                  a_table_wr_r;
  span_t                 a_span_r     [NUM_SPANS];

  always_ff @(posedge i_clk) begin
    if (a_load) begin
      a_cmd_r      <= i_cmd;
      a_first_r    <= i_first;
      a_meta_r     <= i_meta;
      a_bad_r      <= field_bad;
      a_unsup_r    <= unsupported;
      a_disjoint_r <= tmu_disjoint;
      a_table_rd_r <= table_rd;
      a_table_wr_r <= table_wr;
      a_span_r     <= span;
    end
  end

  // ==========================================================================
  // Stage P and B: command and spans
  // ==========================================================================
  cmd_raw_t              p_cmd_r;
  logic                  p_first_r;
  logic     [META_W-1:0] p_meta_r;
  logic                  p_bad_r;
  logic                  p_unsup_r;
  logic                  p_disjoint_r;
  logic                  p_table_rd_r;
  logic                  p_table_wr_r;

  always_ff @(posedge i_clk) begin
    if (p_load) begin
      p_cmd_r      <= a_cmd_r;
      p_first_r    <= a_first_r;
      p_meta_r     <= a_meta_r;
      p_bad_r      <= a_bad_r;
      p_unsup_r    <= a_unsup_r;
      p_disjoint_r <= a_disjoint_r;
      p_table_rd_r <= a_table_rd_r;
      p_table_wr_r <= a_table_wr_r;
    end
  end

  cmd_raw_t              b_cmd_r;
  logic                  b_first_r;
  logic     [META_W-1:0] b_meta_r;
  logic                  b_bad_r;
  logic                  b_unsup_r;
  logic                  b_disjoint_r;
  logic                  b_table_rd_r;
  logic                  b_table_wr_r;

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      b_cmd_r      <= p_cmd_r;
      b_first_r    <= p_first_r;
      b_meta_r     <= p_meta_r;
      b_bad_r      <= p_bad_r;
      b_unsup_r    <= p_unsup_r;
      b_disjoint_r <= p_disjoint_r;
      b_table_rd_r <= p_table_rd_r;
      b_table_wr_r <= p_table_wr_r;
    end
  end

  logic   [NUM_SPANS-1:0] b_rd;
  logic   [NUM_SPANS-1:0] b_wr;
  logic   [NUM_SPANS-1:0] b_over;
  logic   [ REGION_W-1:0] b_lo     [NUM_SPANS];
  logic   [ REGION_W-1:0] b_hi     [NUM_SPANS];
  gaddr_t                 b_src_lo;
  gaddr_t                 b_src_hi;
  gaddr_t                 b_dst_lo;
  gaddr_t                 b_dst_hi;

  cpr_cmd_decode_span u_span (
    .i_clk      (i_clk),
    .i_p_load   (p_load),
    .i_b_load   (b_load),
    .i_span     (a_span_r),
    .o_rd       (b_rd),
    .o_wr       (b_wr),
    .o_over     (b_over),
    .o_lo       (b_lo),
    .o_hi       (b_hi),
    .o_src_first(b_src_lo),
    .o_src_last (b_src_hi),
    .o_dst_first(b_dst_lo),
    .o_dst_last (b_dst_hi)
  );

  // ==========================================================================
  // Stage C: region sets and result
  // ==========================================================================
  logic        range_bad;
  region_set_t rd_set;
  region_set_t wr_set;

  always_comb begin
    range_bad = 1'b0;
    rd_set    = '0;
    wr_set    = '0;
    for (int i = 0; i < NUM_SPANS; i++) begin
      logic [NUM_REGIONS-1:0] mask;
      mask = ({NUM_REGIONS{1'b1}} << b_lo[i]) &
             ({NUM_REGIONS{1'b1}} >> (REGION_W'(NUM_REGIONS - 1) - b_hi[i]));
      range_bad = range_bad || ((b_rd[i] || b_wr[i]) && b_over[i]);
      if (b_rd[i]) begin
        rd_set[NUM_REGIONS-1:0] = rd_set[NUM_REGIONS-1:0] | mask;
      end
      if (b_wr[i]) begin
        wr_set[NUM_REGIONS-1:0] = wr_set[NUM_REGIONS-1:0] | mask;
      end
    end
    range_bad = range_bad || (b_disjoint_r && (b_src_lo <= b_dst_hi) && (b_dst_lo <= b_src_hi));
    rd_set[REGION_TABLE] = b_table_rd_r;
    wr_set[REGION_TABLE] = b_table_wr_r;
  end

  always_ff @(posedge i_clk) begin
    if (c_load) begin
      o_cmd         <= b_cmd_r;
      o_first       <= b_first_r;
      o_meta        <= b_meta_r;
      o_malformed   <= b_bad_r || range_bad;
      o_unsupported <= !(b_bad_r || range_bad) && b_unsup_r;
      o_rd_regions  <= rd_set;
      o_wr_regions  <= wr_set;
    end
  end

  assign o_valid = c_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
    o_cmd
  ) && $stable(
    o_malformed
  ) && $stable(
    o_unsupported
  ) && $stable(
    o_meta
  ));

  a_in_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
    i_valid
  ) && !$isunknown(
    i_ready
  ));

  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> !(o_malformed && o_unsupported));

endmodule
