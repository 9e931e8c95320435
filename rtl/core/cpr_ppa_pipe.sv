// ============================================================================
// cpr_ppa_pipe.sv  PPA lanes, operand delays and function stage
// ============================================================================
module cpr_ppa_pipe
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_lut_pkg::*;
  import cpr_ppa_pkg::*;
#(
  parameter int unsigned FUNC_LAT = LUT_LAT + LUT_GROUPS - 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Place of the function stage, held while beats are in the pipeline
  input func_route_e i_route,

  // Beat from the input stage
  input beat_ctl_t                    i_beat,
  input fi32_t      [DRAIN_LANES-1:0] i_value,
  input fi32_t      [DRAIN_LANES-1:0] i_bias,
  input logic                         i_negate,
  input func_e                        i_func,
  input comb_mode_e                   i_comb_mode,
  input elem_t      [DRAIN_LANES-1:0] i_comb_elem,
  input bexp_t      [   AUX_TABLES-1:0] i_comb_exp,

  // Rescale operand, picked by the input stage for the beat one cycle
  // ahead of the lane multipliers
  output row_idx_t                          o_scale_row,
  output logic       [DRAIN_BEAT_W-1:0]     o_scale_beat,
  input  fi32_t      [ DRAIN_LANES-1:0]     i_scale,

  output acc_drain_t o_beat,

  // Lookup port of the table engine
  output logic  [LUT_GROUPS-1:0] o_lut_req_valid,
  input  logic  [LUT_GROUPS-1:0] i_lut_req_ready,
  output func_e                  o_lut_req_func,
  output fi32_t [LUT_LANES-1:0]  o_lut_req_value,
  input  logic  [LUT_GROUPS-1:0] i_lut_rsp_valid,
  input  fi32_t [LUT_LANES-1:0]  i_lut_rsp_value
);

  localparam int unsigned PRE_LAT = FUNC_LAT + FUNC_HOLD;
  localparam int unsigned CTL_LAT = LANE_LAT + PRE_LAT;

  // ==========================================================================
  // Lanes: bias, rescale, rotary and combine
  // ==========================================================================
  // Every lane has one 24 x 24 multiplier for rescale and one 24 x 9
  // multiplier that rotary and combine share, since a command never enables
  // both. Rescale and combine multiply may run together at full rate.
  // Beats with a function run FUNC_LAT cycles longer, and those ahead of
  // combine carry its operands that much further. The stages past the lanes
  // drop the beats of a route without a function.
  beat_ctl_t                    ctl_r       [CTL_LAT];
  func_e                        func_r      [LANE_LAT];
  logic       [    COMB_AT:0]   rot_valid_r;
  fi32_t      [DRAIN_LANES-1:0] scaled;
  logic       [DRAIN_LANES-1:0] scaled_mask;
  fi32_t      [DRAIN_LANES-1:0] result;
  fi32_t      [DRAIN_LANES-1:0] func_value;
  logic                         func_pre;
  comb_mode_e                   lane_mode;
  elem_t      [DRAIN_LANES-1:0] lane_elem_r;
  bexp_t      [            1:0] lane_exp_r;

  assign func_pre = (i_route == ROUTE_PRE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < CTL_LAT; s++) begin
        ctl_r[s].valid <= 1'b0;
      end
      rot_valid_r <= '0;
    end else begin
      ctl_r[0].valid <= i_beat.valid;
      for (int s = 1; s < CTL_LAT; s++) begin
        ctl_r[s].valid <= ctl_r[s-1].valid && (s != LANE_LAT || i_route != ROUTE_NONE);
      end
      rot_valid_r <= {rot_valid_r[COMB_AT-1:0],
                      i_beat.valid && i_comb_mode == COMB_MODE_ROT};
    end
  end

  always_ff @(posedge i_clk) begin
    {ctl_r[0].row, ctl_r[0].beat, ctl_r[0].last, ctl_r[0].desc} <=
        {i_beat.row, i_beat.beat, i_beat.last, i_beat.desc};
    for (int s = 1; s < CTL_LAT; s++) begin
      {ctl_r[s].row, ctl_r[s].beat, ctl_r[s].last, ctl_r[s].desc} <=
          {ctl_r[s-1].row, ctl_r[s-1].beat, ctl_r[s-1].last, ctl_r[s-1].desc};
    end
    func_r[0] <= i_func;
    for (int s = 1; s < LANE_LAT; s++) begin
      func_r[s] <= func_r[s-1];
    end
  end

  // The input stage picks the rescale operand in the cycle before the
  // multipliers take it
  assign o_scale_row  = ctl_r[ADD_LAT-2].row;
  assign o_scale_beat = ctl_r[ADD_LAT-2].beat;

  // ==========================================================================
  // Combine operand delay
  // ==========================================================================
  // The combine and rotary operands wait in a RAM written every cycle. The
  // read address trails the write address by the delay of the route, so
  // the route selects no data on the way to the lanes. At full size the
  // RAM is four register-file macros, which replace about 3,000 flops.
  localparam int unsigned OPS_DEPTH = 32;
  localparam int unsigned OPS_DIRECT = COMB_AT - 1;
  localparam int unsigned OPS_WITH_FUNC = COMB_AT - 1 + PRE_LAT;

  typedef logic [$clog2(OPS_DEPTH)-1:0] ops_addr_t;

  typedef struct packed {
    comb_mode_e                   mode;
    elem_t      [DRAIN_LANES-1:0] elem;
    bexp_t      [1:0]             exp;
  } comb_ops_t;

  ops_addr_t ops_waddr_r;
  ops_addr_t ops_raddr;
  comb_ops_t ops_in;
  comb_ops_t ops_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ops_waddr_r <= '0;
    end else begin
      ops_waddr_r <= ops_waddr_r + ops_addr_t'(1);
    end
  end

  // Read data comes one cycle after its address
  assign ops_raddr = ops_waddr_r - ops_addr_t'((func_pre ? OPS_WITH_FUNC : OPS_DIRECT) - 1);
  assign ops_in    = '{mode: i_comb_mode, elem: i_comb_elem, exp: i_comb_exp};

  cpr_ram_1r1w #(
    .WIDTH($bits(comb_ops_t)),
    .DEPTH(OPS_DEPTH)
  ) u_ops (
    .i_clk  (i_clk),
    .i_re   (i_rst_n),
    .i_raddr(ops_raddr),
    .o_rdata(ops_out),
    .i_we   (i_rst_n),
    .i_waddr(ops_waddr_r),
    .i_wdata(ops_in)
  );

  always_ff @(posedge i_clk) begin
    lane_elem_r <= ops_out.elem;
    lane_exp_r  <= ops_out.exp;
  end

  assign lane_mode = ops_out.mode;

  for (genvar l = 0; l < DRAIN_LANES; l++) begin : g_lane
    localparam int unsigned PAIR = l ^ 1;
    localparam int unsigned EVEN_L = l - (l % 2);
    mx_value_t comb_t;
    mx_value_t comb_s;

    // Each lane keeps its own copy of the mode, which selects the
    // multiplier operands. One register for all lanes would drive about
    // a thousand loads on that path.
    (* keep *) comb_mode_e lane_mode_r;
    (* keep *) logic       second_r;
    (* keep *) logic       take_hold_r;
    (* keep *) logic       take_pair_r;

    always_ff @(posedge i_clk) begin
      lane_mode_r <= lane_mode;
      second_r    <= rot_valid_r[COMB_AT-1];
      take_hold_r <= rot_valid_r[COMB_AT-1] || (func_pre && lane_mode != COMB_MODE_ROT);
      take_pair_r <= !rot_valid_r[COMB_AT-1] && (l % 2 == 1) && lane_mode == COMB_MODE_ROT;
    end

    // Combine takes the lane's own element, from its code when it is
    // MXFP8. Rotary takes the pair's cos (even lane) and sin (odd lane)
    // elements with their exponents.
    always_comb begin
      case (lane_mode_r)
        COMB_MODE_ROT: begin
          comb_t = '{elem: lane_elem_r[EVEN_L], exp: op_exp_t'(lane_exp_r[0])};
          comb_s = '{elem: lane_elem_r[EVEN_L+1], exp: op_exp_t'(lane_exp_r[1])};
        end
        COMB_MODE_MUL_FP8, COMB_MODE_ADD_FP8: begin
          comb_t = e4m3_operand(lane_elem_r[l], lane_exp_r[0]);
          comb_s = comb_t;
        end
        default: begin
          comb_t = '{elem: lane_elem_r[l], exp: op_exp_t'(lane_exp_r[0])};
          comb_s = comb_t;
        end
      endcase
    end

    cpr_ppa_lane #(
      .EVEN(l % 2 == 0)
    ) u_lane (
      .i_clk        (i_clk),
      .i_value      (i_value[l]),
      .i_bias       (i_bias[l]),
      .i_negate     (i_negate),
      .i_scale      (i_scale[l]),
      .i_comb_mode  (lane_mode_r),
      .i_comb_second(second_r),
      .i_take_hold  (take_hold_r),
      .i_take_pair  (take_pair_r),
      .i_comb_t     (comb_t),
      .i_comb_s     (comb_s),
      .i_pair       (scaled[PAIR]),
      .i_pair_mask  (scaled_mask[PAIR]),
      .o_scaled     (scaled[l]),
      .o_scaled_mask(scaled_mask[l]),
      .i_func_sel   (func_pre),
      .i_func_value (func_value[l]),
      .o_result     (result[l])
    );
  end

  // ==========================================================================
  // Function stage
  // ==========================================================================
  // Ahead of combine the stage takes the rescaled values, after rotary the
  // lane results
  logic                         func_valid;
  func_e                        func_in;
  fi32_t      [DRAIN_LANES-1:0] func_arg;
  fi32_t      [DRAIN_LANES-1:0] func_result;

  always_comb begin
    func_valid = 1'b0;
    func_in    = func_r[COMB_AT-1];
    func_arg   = scaled;
    case (i_route)
      ROUTE_PRE: begin
        func_valid = ctl_r[COMB_AT-1].valid;
      end
      ROUTE_POST: begin
        func_valid = ctl_r[LANE_LAT-1].valid;
        func_in    = func_r[LANE_LAT-1];
        func_arg   = result;
      end
      default: begin
      end
    endcase
  end

  cpr_ppa_func u_func (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (func_valid),
    .i_func     (func_in),
    .i_value    (func_arg),
    .o_value    (func_result),
    .o_req_valid(o_lut_req_valid),
    .i_req_ready(i_lut_req_ready),
    .o_req_func (o_lut_req_func),
    .o_req_value(o_lut_req_value),
    .i_rsp_valid(i_lut_rsp_valid),
    .i_rsp_value(i_lut_rsp_value)
  );

  assign func_value = func_result;

  // ==========================================================================
  // Output beat
  // ==========================================================================
  // Lanes at and above the tile's lanes leave as zero
  beat_ctl_t out_ctl;

  always_comb begin
    case (i_route)
      ROUTE_PRE:  out_ctl = ctl_r[CTL_LAT-1];
      ROUTE_POST: out_ctl = ctl_r[CTL_LAT-2];
      default:    out_ctl = ctl_r[LANE_LAT-1];
    endcase
  end

  always_comb begin
    o_beat       = '0;
    o_beat.valid = out_ctl.valid;
    o_beat.row   = out_ctl.row;
    o_beat.beat  = out_ctl.beat;
    o_beat.last  = out_ctl.last;
    o_beat.desc  = out_ctl.desc;
    for (int l = 0; l < DRAIN_LANES; l++) begin
      if ((BLOCK_W + 1)'(out_ctl.beat) * (BLOCK_W + 1)'(DRAIN_LANES) +
          (BLOCK_W + 1)'(l) < out_ctl.desc.lanes) begin
        o_beat.value[l] = (i_route == ROUTE_POST) ? func_result[l] : result[l];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (OPS_WITH_FUNC > OPS_DEPTH || OPS_DIRECT < 2) begin : g_ops_depth
    $error("cpr_ppa_pipe: combine operand delay outside the RAM");
  end

  a_rotary_second_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rot_valid_r[COMB_AT] |-> !ctl_r[COMB_AT-1].valid);

endmodule
