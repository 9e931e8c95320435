// ============================================================================
// cpr_cmd_decode_mm.sv  TMATMUL field checks and gbuf spans
// ============================================================================
module cpr_cmd_decode_mm
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_cmd_decode_pkg::*;
(
  input  cmd_raw_t i_cmd,
  output logic     o_field_bad,
  output logic     o_table_rd,
  output span_t    o_span     [NUM_SPANS]
);

  // The view leaves the opcode and the fields that need no check unread
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_mm_t mm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mm = cmd_mm_t'(i_cmd);

  // Per-segment TMATMUL geometry
  logic  [SPAN_W-1:0] seg_n       [  MM_SEGS];
  logic  [SPAN_W-1:0] seg_streamed[  MM_SEGS];
  logic  [SPAN_W-1:0] seg_station [  MM_SEGS];
  logic               seg_used    [  MM_SEGS];

  always_comb begin
    for (int s = 0; s < MM_SEGS; s++) begin
      seg_used[s]     = MM_NSEG_W'(s) <= mm.nseg_m1;
      seg_n[s]        = SPAN_W'(mm.seg[s].n);
      seg_streamed[s] = mm.seg[s].in0_stationary ? seg_n[s] : SPAN_W'(mm.m);
      seg_station[s]  = mm.seg[s].in0_stationary ? SPAN_W'(mm.m) : seg_n[s];
    end
  end

  // ==========================================================================
  // Checks and spans
  // ==========================================================================
  logic  field_bad;
  logic  table_rd;
  span_t span      [NUM_SPANS];

  always_comb begin
    logic any_rotary;

    for (int i = 0; i < NUM_SPANS; i++) begin
      span[i] = '0;
    end
    field_bad  = 1'b0;
    table_rd   = 1'b0;
    any_rotary = 1'b0;

    for (int s = 0; s < MM_SEGS; s++) begin
      any_rotary = any_rotary || (seg_used[s] && mm.seg[s].rotary);
    end
    // Codes and ranges
    field_bad = (|mm.rsvd0) || core_bad(mm.core) || (mm.nseg_m1 == 2'd3);
    field_bad = field_bad || (mm.init == init_mode_e'(2'd3)) || (mm.func > FUNC_SILU) ||
        (mm.pp.combine == combine_e'(2'd3)) || comb_fp8_bad(mm.pp.comb_fp8, mm.pp.combine);
    field_bad = field_bad || rows_bad(SPAN_W'(mm.m)) || blocks_bad(SPAN_W'(mm.k));
    field_bad = field_bad || ((mm.init != INIT_ZERO) && (mm.nseg_m1 != 2'd0));
    for (int s = 0; s < MM_SEGS; s++) begin
      field_bad = field_bad || (seg_used[s] && mm.seg[s].rotary &&
                                (mm.seg[s].in0_stationary || (mm.init != INIT_ZERO)));
    end

    // Post-processing operands
    field_bad = field_bad || (any_rotary && (mm.pp.combine != COMB_NONE)) ||
      vec_bad(mm.pp.bias_mode, mm.bias_arg) || vec_bad(mm.pp.scale_mode, mm.scale_arg);
    field_bad = field_bad || ((any_rotary || (mm.pp.combine != COMB_NONE)) &&
                              addr_bad(mm.aux_a)) || (any_rotary && addr_bad(mm.aux_b));

    // Rotary tables, init_b their pitch_g once rows init_a to init_a + m - 1
    // cross a row group
    field_bad = field_bad || (any_rotary && (mm.init_b < SPAN_W'(BLOCK + 1)) &&
                              (SPAN_W'(BLOCK_W'(mm.init_a)) + SPAN_W'(mm.m) > SPAN_W'(BLOCK)));

    // Pitches and segments
    field_bad = field_bad ||
      pitch_bad(SPAN_W'(mm.m), SPAN_W'(mm.k), mm.in0_pitch_g, mm.in0_pitch_k, op_tile(mm.in0_fmt));
    for (int s = 0; s < MM_SEGS; s++) begin
      if (seg_used[s]) begin
        field_bad = field_bad || rows_bad(seg_n[s]) || mm.seg[s].rsvd_a ||
          (mm.seg[s].rsvd_b != '0) ||
          pitch_bad(seg_n[s], SPAN_W'(mm.k), mm.in1_pitch_g, mm.in1_pitch_k, op_tile(mm.in1_fmt));
        // The combine tensor takes the output pitches, so they are checked
        // without an output too. An FI32 output tile holds the MXINT8 one.
        if ((mm.out_fmt != OUT_NONE) || (mm.pp.combine != COMB_NONE)) begin
          field_bad = field_bad || pitch_bad(
            seg_streamed[s],
            groups_m1(
              seg_station[s]
            ) + SPAN_W'(1),
            mm.out_pitch_g,
            mm.out_pitch_k,
            out_tile(
              mm.out_fmt)
          );
        end
      end else begin
        field_bad = field_bad || (mm.seg[s] != '0);
      end
    end
    if (mm.init == INIT_PSUM) begin
      field_bad = field_bad || pitch_bad(seg_streamed[0], groups_m1(seg_station[0]) + SPAN_W'(1),
                                         mm.init_b, mm.init_a, TILE_FI32);
    end

    table_rd = mm.func != FUNC_NONE;

    span[SPAN_IN0] = tensor_span(
      1'b1,
      1'b0,
      mm.in0_base,
      SPAN_W'(mm.m),
      SPAN_W'(mm.k),
      mm.in0_pitch_g,
      mm.in0_pitch_k,
      op_tile(
        mm.in0_fmt)
    );
    for (int s = 0; s < MM_SEGS; s++) begin
      span[SPAN_IN1+s] = tensor_span(
        seg_used[s],
        1'b0,
        mm.seg[s].in1_base,
        seg_n[s],
        SPAN_W'(mm.k),
        mm.in1_pitch_g,
        mm.in1_pitch_k,
        op_tile(
          mm.in1_fmt)
      );
    end
    for (int s = 0; s < MM_SEGS; s++) begin
      span[(s==0)?SPAN_OUT0 : SPAN_OUT1+s-1] = tensor_span(
        1'b0,
        seg_used[s] && (mm.out_fmt != OUT_NONE),
        mm.seg[s].out_base,
        seg_streamed[s],
        groups_m1(
          seg_station[s]
        ) + SPAN_W'(1),
        mm.out_pitch_g,
        mm.out_pitch_k,
        out_tile(
          mm.out_fmt)
      );
    end
    begin
      logic [SPAN_W-1:0] total_n;
      logic [SPAN_W-1:0] rot_n;
      total_n = '0;
      rot_n   = '0;
      for (int s = 0; s < MM_SEGS; s++) begin
        if (seg_used[s]) begin
          total_n = total_n + seg_n[s];
          if (mm.seg[s].rotary && (seg_n[s] > rot_n)) begin
            rot_n = seg_n[s];
          end
        end
      end
      span[SPAN_BIAS]  = vec_span(mm.pp.bias_mode, mm.bias_arg[15:0], total_n, SPAN_W'(mm.m));
      span[SPAN_SCALE] = vec_span(mm.pp.scale_mode, mm.scale_arg[15:0], total_n, SPAN_W'(mm.m));

      // Combine tensors on each segment's output grid; rotary, which
      // excludes combine, takes the first two spans for the cos and sin
      // tables. A table span starts at its base rather than at the
      // command's first position, which only widens the range.
      for (int s = 0; s < MM_SEGS; s++) begin
        span[SPAN_AUX+s] = tensor_span(
          seg_used[s] && (mm.pp.combine != COMB_NONE),
          1'b0,
          mm.aux_a,
          seg_streamed[s],
          groups_m1(
            seg_station[s]
          ) + SPAN_W'(1),
          mm.out_pitch_g,
          mm.out_pitch_k,
          TILE_MX8
        );
      end
      if (any_rotary) begin
        for (int t = 0; t < 2; t++) begin
          span[SPAN_AUX+t] = '{
            rd: 1'b1,
            wr: 1'b0,
            base: (t == 0) ? mm.aux_a : mm.aux_b,
            count_a_m1: SPAN_W'((SPAN_CARRY_W'(mm.init_a) + SPAN_CARRY_W'(mm.m) - SPAN_CARRY_W'(1)) >> BLOCK_W),
            pitch_a: mm.init_b,
            count_b_m1: groups_m1(rot_n),
            pitch_b: SPAN_W'(BLOCK + 1),
            size: SPAN_W'(BLOCK + 1)
          };
        end
      end
    end

    span[SPAN_PSUM] = tensor_span(
      mm.init == INIT_PSUM,
      1'b0,
      mm.init_base,
      seg_streamed[0],
      groups_m1(
        seg_station[0]
      ) + SPAN_W'(1),
      mm.init_b,
      mm.init_a,
      TILE_FI32
    );
  end

  assign o_field_bad = field_bad;
  assign o_table_rd  = table_rd;
  assign o_span      = span;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Every span of a TMATMUL either reads or writes
  always_comb begin
    for (int i = 0; i < NUM_SPANS; i++) begin
      a_span_one_way : assert (!(o_span[i].rd && o_span[i].wr));
    end
  end
`endif

endmodule
