// ============================================================================
// cpr_tmu_seq.sv  Tensor unit move sequencer and hazard tracker
// ============================================================================
module cpr_tmu_seq
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_tmu_pkg::*;
#(
  parameter int unsigned NUM_TRACK = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // Commands
  input  logic       i_issue_valid,
  input  tmu_issue_t i_issue,
  output logic       o_issue_ready,
  input  logic       i_abort,

  // Read requests
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  logic       i_rd_credit,

  // Operations in issue order
  output logic    o_op_valid,
  output tmu_op_t o_op,
  input  logic    i_op_ready,

  // Oldest move has had its last write performed
  input logic i_move_done,

  output logic o_busy
);

  localparam int unsigned TRACK_W = $clog2(NUM_TRACK);
  localparam int unsigned TCOUNT_W = $clog2(NUM_TRACK + 1);

  // Row offsets within a move, from the 5-bit row fields and the 6-bit row
  // count. The flops hold only these bits, because higher bits would only
  // ever load zero and have no reset. Bit 0 of the source offset is the
  // inverse of bit 0 of the source row, so it is not held either.
  localparam int unsigned OFS_W = 6;
  localparam int unsigned LAST_W = 7;

  typedef logic [TRACK_W-1:0] track_ptr_t;
  typedef logic [TCOUNT_W-1:0] track_count_t;
  typedef logic [OFS_W-1:0] row_ofs_t;
  typedef logic [LAST_W-1:0] row_last_t;

  typedef enum logic [2:0] {
    PH_IDLE    = 3'd0,
    PH_SRC_EXP = 3'd1,
    PH_SRC_ROW = 3'd2,
    PH_DST_EXP = 3'd3,
    PH_ROWS    = 3'd4,
    PH_END     = 3'd5
  } phase_e;

  function automatic track_ptr_t track_next(track_ptr_t ptr);
    return (ptr == track_ptr_t'(NUM_TRACK - 1)) ? '0 : ptr + track_ptr_t'(1);
  endfunction

  function automatic logic meets(gaddr_t a_lo, gaddr_t a_hi, gaddr_t b_lo, gaddr_t b_hi);
    return (a_lo <= b_hi) && (b_lo <= a_hi);
  endfunction

  // ==========================================================================
  // Command registers
  // ==========================================================================
  // Addresses are taken modulo the gbuf size. The decoder has checked that
  // every tile of the command lies inside it, so no sum wraps.
  phase_e           phase_r;
  tmu_kind_e        kind_r;
  logic             src_fp8_r;
  logic             dst_fp8_r;
  tag_t             tag_r;
  tmu_byte_t        rows_m1_r;
  tmu_byte_t        src_row_r;
  tmu_byte_t        dst_row_r;
  logic [OFS_W-1:1] src_ofs_r;
  row_ofs_t         src_ofs;
  row_ofs_t         dst_ofs_r;
  row_last_t        src_last_r;
  row_last_t        dst_last_r;
  gaddr_t           src_stride1_r;
  gaddr_t           src_stride2_r;
  gaddr_t           dst_stride1_r;
  gaddr_t           dst_stride2_r;
  tmu_count_t       count1_m1_r;
  tmu_count_t       count2_m1_r;

  // Next move to start, and the first move of its line
  tmu_count_t       c1_r;
  tmu_count_t       c2_r;
  gaddr_t           mv_src_r;
  gaddr_t           mv_dst_r;
  gaddr_t           line_src_r;
  gaddr_t           line_dst_r;

  // Move in progress
  logic             move_open_r;
  logic             last_move_r;
  logic             dst_read_r;
  gaddr_t           cur_dst_r;
  gaddr_t           rd_ptr_r;
  gaddr_t           wr_ptr_r;
  tmu_byte_t        row_r;

  // ==========================================================================
  // Hazard tracker
  // ==========================================================================
  // Each started move holds an entry with its destination tile range until
  // its exponent word write has been performed. A move starts only when
  // neither its source nor its destination tile meets a held entry, so a
  // read never overtakes an earlier write of its word.
  gaddr_t           trk_lo_r      [NUM_TRACK];
  gaddr_t           trk_hi_r      [NUM_TRACK];
  logic [NUM_TRACK-1:0] trk_valid_r;
  track_ptr_t       trk_alloc_r;
  track_ptr_t       trk_free_r;
  track_count_t     trk_count_r;
  logic             hz_hit_r;
  logic             hz_valid_r;
  logic             hz_hit;
  logic             take;
  logic             move_start;
  logic             start_ok;

  always_comb begin
    gaddr_t src_hi;
    gaddr_t dst_hi;
    src_hi = mv_src_r + gaddr_t'(src_last_r);
    dst_hi = mv_dst_r + gaddr_t'(dst_last_r);
    hz_hit = 1'b0;
    for (int i = 0; i < NUM_TRACK; i++) begin
      if (trk_valid_r[i]) begin
        hz_hit = hz_hit || meets(mv_dst_r, dst_hi, trk_lo_r[i], trk_hi_r[i]) ||
          ((kind_r != TMU_ZERO) && meets(mv_src_r, src_hi, trk_lo_r[i], trk_hi_r[i]));
      end
    end
  end

  // The check is registered and taken as valid one cycle after the last
  // change of the next move or of the held entries that could add a hazard
  always_ff @(posedge i_clk) begin
    hz_hit_r <= hz_hit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hz_valid_r <= 1'b0;
    end else begin
      hz_valid_r <= !(take || move_start);
    end
  end

  assign start_ok = hz_valid_r && !hz_hit_r && (trk_count_r != track_count_t'(NUM_TRACK));

  always_ff @(posedge i_clk) begin
    if (move_start) begin
      trk_lo_r[trk_alloc_r] <= mv_dst_r;
      trk_hi_r[trk_alloc_r] <= mv_dst_r + gaddr_t'(dst_last_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_valid_r <= '0;
      trk_alloc_r <= '0;
      trk_free_r  <= '0;
      trk_count_r <= '0;
    end else begin
      if (move_start) begin
        trk_valid_r[trk_alloc_r] <= 1'b1;
        trk_alloc_r              <= track_next(trk_alloc_r);
      end
      if (i_move_done) begin
        trk_valid_r[trk_free_r] <= 1'b0;
        trk_free_r              <= track_next(trk_free_r);
      end
      trk_count_r <= trk_count_r + track_count_t'(move_start) - track_count_t'(i_move_done);
    end
  end

  // ==========================================================================
  // Abort
  // ==========================================================================
  // The abort is registered before it reaches the operation choice, whose
  // result enables the move walk registers. A command in progress therefore
  // issues one more operation after the abort rises. A new command is
  // refused at once.
  logic abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
    end else begin
      abort_r <= i_abort;
    end
  end

  // ==========================================================================
  // Operation choice
  // ==========================================================================
  tmu_op_t op;
  phase_e  op_phase;
  logic    want;
  logic    emit;
  logic    first_op;
  logic    fold;
  logic    rows_end;
  gaddr_t  rd_addr;
  phase_e  first_phase;

  assign first_op    = !move_open_r;
  assign rows_end    = (row_r == rows_m1_r);
  assign first_phase = (kind_r == TMU_ZERO) ? PH_DST_EXP : PH_SRC_EXP;

  // The end of a move rides on the first read of the next move of the
  // command, so that a move costs one cycle per word read. It goes alone
  // when the next move has to wait for a hazard, and at the end of the
  // command.
  assign fold = (phase_r == PH_END) && !abort_r && !last_move_r && start_ok;

  always_comb begin
    op          = '0;
    op.kind     = kind_r;
    op.src_fp8  = src_fp8_r;
    op.dst_fp8  = dst_fp8_r;
    op.tag      = tag_r;
    op.pos      = dst_row_r;
    rd_addr     = rd_ptr_r;
    want        = 1'b0;
    op_phase    = fold ? first_phase : phase_r;

    if (phase_r != PH_IDLE && (abort_r || (phase_r == PH_END && !fold))) begin
      // An abort ends the command after the operation in flight, writing
      // back the exponent word if it has been read
      op.op       = TOP_END;
      op.wr       = dst_read_r;
      op.waddr    = move_open_r ? cur_dst_r : '0;
      op.move_end = move_open_r;
      op.cmd_last = last_move_r || abort_r;
      want        = 1'b1;
    end else begin
      case (op_phase)
        PH_SRC_EXP: begin
          op.op   = TOP_SRC_EXP;
          op.rd   = 1'b1;
          rd_addr = mv_src_r;
          want    = start_ok;
        end
        PH_SRC_ROW: begin
          op.op = TOP_SRC_ROW;
          op.rd = 1'b1;
          want  = 1'b1;
        end
        PH_DST_EXP: begin
          op.op   = TOP_DST_EXP;
          op.rd   = 1'b1;
          rd_addr = (first_op || fold) ? mv_dst_r : cur_dst_r;
          want    = (!first_op && !fold) || start_ok;
        end
        PH_ROWS: begin
          op.op    = TOP_ROW;
          op.rd    = kind_r != TMU_ZERO;
          op.wr    = 1'b1;
          op.waddr = wr_ptr_r;
          op.sbyte = (kind_r == TMU_APPEND) ? src_row_r : src_row_r + row_r;
          op.dbyte = (kind_r == TMU_APPEND) ? row_r : dst_row_r + row_r;
          rd_addr  = (kind_r == TMU_APPEND) ? wr_ptr_r : rd_ptr_r;
          want     = 1'b1;
        end
        default: ;
      endcase
      if (fold) begin
        op.wr       = dst_read_r;
        op.waddr    = cur_dst_r;
        op.move_end = 1'b1;
      end
      if (op.rd) begin
        want = want && i_rd_credit;
      end
    end
  end

  assign o_rd_req.valid = want && op.rd && i_op_ready;
  assign o_rd_req.addr  = rd_addr;
  assign emit           = want && i_op_ready && (!op.rd || i_rd_ready);
  assign o_op_valid     = emit;
  assign o_op           = op;

  assign move_start     = emit && (first_op || fold) && (op.op != TOP_END);
  assign o_issue_ready  = (phase_r == PH_IDLE) && !i_abort;
  assign take           = i_issue_valid && o_issue_ready;

  // ==========================================================================
  // Sequence state
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= PH_IDLE;
      move_open_r <= 1'b0;
      dst_read_r  <= 1'b0;
    end else if (take) begin
      phase_r     <= (i_issue.cmd.kind == TMU_ZERO) ? PH_DST_EXP : PH_SRC_EXP;
      move_open_r <= 1'b0;
      dst_read_r  <= 1'b0;
    end else if (emit) begin
      if (move_start) begin
        move_open_r <= 1'b1;
      end
      case (op.op)
        TOP_SRC_EXP: begin
          phase_r    <= (kind_r == TMU_APPEND) ? PH_SRC_ROW : PH_DST_EXP;
          dst_read_r <= 1'b0;
        end
        TOP_SRC_ROW: phase_r <= PH_DST_EXP;
        TOP_DST_EXP: begin
          phase_r    <= PH_ROWS;
          dst_read_r <= 1'b1;
        end
        TOP_ROW: begin
          if (rows_end) begin
            phase_r <= PH_END;
          end
        end
        default: begin
          phase_r     <= op.cmd_last ? PH_IDLE : first_phase;
          move_open_r <= 1'b0;
          dst_read_r  <= 1'b0;
        end
      endcase
    end
  end

  // Command fields
  assign src_ofs = {src_ofs_r, !src_row_r[0]};

  always_ff @(posedge i_clk) begin
    if (take) begin
      kind_r        <= i_issue.cmd.kind;
      src_fp8_r     <= i_issue.cmd.src_fp8;
      dst_fp8_r     <= i_issue.cmd.dst_fp8;
      tag_r         <= i_issue.tag;
      rows_m1_r     <= tmu_byte_t'(i_issue.cmd.rows - 6'd1);
      src_row_r     <= tmu_byte_t'(i_issue.cmd.src_row);
      dst_row_r     <= tmu_byte_t'(i_issue.cmd.dst_row);
      src_ofs_r     <= (OFS_W - 1)'(i_issue.cmd.src_row >> 1) +
                       (OFS_W - 1)'(i_issue.cmd.src_row[0]);
      dst_ofs_r     <= (i_issue.cmd.kind == TMU_APPEND) ? row_ofs_t'(1) :
                       row_ofs_t'(i_issue.cmd.dst_row) + row_ofs_t'(1);
      src_last_r    <= (i_issue.cmd.kind == TMU_APPEND) ?
                       row_last_t'(i_issue.cmd.src_row) + row_last_t'(1) :
                       row_last_t'(i_issue.cmd.src_row) + row_last_t'(i_issue.cmd.rows);
      dst_last_r    <= (i_issue.cmd.kind == TMU_APPEND) ? row_last_t'(i_issue.cmd.rows) :
                       row_last_t'(i_issue.cmd.dst_row) + row_last_t'(i_issue.cmd.rows);
      src_stride1_r <= gaddr_t'(i_issue.cmd.src_stride1);
      src_stride2_r <= gaddr_t'(i_issue.cmd.src_stride2);
      dst_stride1_r <= gaddr_t'(i_issue.cmd.dst_stride1);
      dst_stride2_r <= gaddr_t'(i_issue.cmd.dst_stride2);
      count1_m1_r   <= i_issue.cmd.count1 - 16'd1;
      count2_m1_r   <= i_issue.cmd.count2 - 16'd1;
    end
  end

  // Move walk, count1 innermost
  always_ff @(posedge i_clk) begin
    if (take) begin
      c1_r       <= '0;
      c2_r       <= '0;
      mv_src_r   <= gaddr_t'(i_issue.cmd.src_base);
      mv_dst_r   <= gaddr_t'(i_issue.cmd.dst_base);
      line_src_r <= gaddr_t'(i_issue.cmd.src_base);
      line_dst_r <= gaddr_t'(i_issue.cmd.dst_base);
    end else if (move_start) begin
      last_move_r <= (c1_r == count1_m1_r) && (c2_r == count2_m1_r);
      cur_dst_r   <= mv_dst_r;
      if (c1_r == count1_m1_r) begin
        c1_r       <= '0;
        c2_r       <= c2_r + 16'd1;
        mv_src_r   <= line_src_r + src_stride2_r;
        mv_dst_r   <= line_dst_r + dst_stride2_r;
        line_src_r <= line_src_r + src_stride2_r;
        line_dst_r <= line_dst_r + dst_stride2_r;
      end else begin
        c1_r     <= c1_r + 16'd1;
        mv_src_r <= mv_src_r + src_stride1_r;
        mv_dst_r <= mv_dst_r + dst_stride1_r;
      end
    end
  end

  // Row pointers
  always_ff @(posedge i_clk) begin
    if (move_start) begin
      rd_ptr_r <= mv_src_r + gaddr_t'(src_ofs);
      wr_ptr_r <= mv_dst_r + gaddr_t'(dst_ofs_r);
      row_r    <= '0;
    end else if (emit && op.op == TOP_ROW) begin
      rd_ptr_r <= rd_ptr_r + gaddr_t'(1);
      wr_ptr_r <= wr_ptr_r + gaddr_t'(1);
      row_r    <= row_r + tmu_byte_t'(1);
    end
  end

  assign o_busy = (phase_r != PH_IDLE) || (trk_count_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The hold check is off during an abort, which turns a pending read into
  // the end of the command
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || abort_r)
    o_rd_req.valid && !i_rd_ready |=> o_rd_req.valid && $stable(o_rd_req.addr));

  a_rd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid |-> !$isunknown(o_rd_req.addr));

  a_take_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> phase_r == PH_IDLE);

  a_track_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trk_count_r <= track_count_t'(NUM_TRACK));

  a_track_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_move_done |-> trk_count_r != '0 && trk_valid_r[trk_free_r]);

  a_start_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    move_start |-> hz_valid_r && !hz_hit_r);

  a_no_x_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(i_issue_valid) && !$isunknown(i_abort));

  a_issue_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> !$isunknown(i_issue));

endmodule
