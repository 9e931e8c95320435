// ============================================================================
// cpr_mpa_array.sv  BLOCK x BLOCK MXINT8 multiply-accumulate array
// ============================================================================
module cpr_mpa_array
  import cpr_pkg::*;
  import cpr_core_pkg::*;
  import cpr_mpa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // The swap fields of the operand go to the stationary buffer
  /* verilator lint_off UNUSEDSIGNAL */
  input mpa_operand_t                        i_operand,
  /* verilator lint_on UNUSEDSIGNAL */
  input elem_t        [BLOCK-1:0][BLOCK-1:0] i_stat_elem,
  input op_exp_t      [BLOCK-1:0]            i_stat_exp,

  output mac_row_t o_row,
  output logic     o_busy
);

  // Lane stages behind the fan-out register
  localparam int unsigned LANE_STAGES = 4;

  typedef struct packed {
    logic       buf_sel;
    row_idx_t   row;
    logic       first;
    logic       last;
    logic       close;
    logic       desc_valid;
    tile_desc_t desc;
  } side_t;

  // ==========================================================================
  // Operand fan-out
  // ==========================================================================
  // Each copy feeds FANOUT_LANES lanes. The copies are equal, so they carry
  // keep to stop synthesis from joining them back into one register.
  (* keep *) elem_t   [FANOUT_COPIES-1:0][BLOCK-1:0] fan_elem_r;
  (* keep *) op_exp_t [FANOUT_COPIES-1:0]            fan_exp_r;
  logic    [    LANE_STAGES:0]                       side_valid_r;
  side_t                                             side_r       [LANE_STAGES+1];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < FANOUT_COPIES; c++) begin
      fan_elem_r[c] <= i_operand.elem;
      fan_exp_r[c]  <= i_operand.exp;
    end
  end

  // ==========================================================================
  // Row sideband
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= '0;
    end else begin
      side_valid_r <= {side_valid_r[LANE_STAGES-1:0], i_operand.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0].buf_sel    <= i_operand.buf_sel;
    side_r[0].row        <= i_operand.row;
    side_r[0].first      <= i_operand.first;
    side_r[0].last       <= i_operand.last;
    side_r[0].close      <= i_operand.close;
    side_r[0].desc_valid <= i_operand.desc_valid;
    side_r[0].desc       <= i_operand.desc;
    for (int s = 1; s <= LANE_STAGES; s++) begin
      side_r[s] <= side_r[s-1];
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  dot_t     [BLOCK-1:0] lane_dot;
  dot_exp_t [BLOCK-1:0] lane_exp;

  for (genvar l = 0; l < BLOCK; l++) begin : g_lane
    cpr_mpa_lane u_lane (
      .i_clk       (i_clk),
      .i_stream    (fan_elem_r[l/FANOUT_LANES]),
      .i_stat      (i_stat_elem[l]),
      .i_stream_exp(fan_exp_r[l/FANOUT_LANES]),
      .i_stat_exp  (i_stat_exp[l]),
      .o_dot       (lane_dot[l]),
      .o_exp       (lane_exp[l])
    );
  end

  // ==========================================================================
  // Output row
  // ==========================================================================
  always_comb begin
    o_row            = '0;
    o_row.valid      = side_valid_r[LANE_STAGES];
    o_row.buf_sel    = side_r[LANE_STAGES].buf_sel;
    o_row.row        = side_r[LANE_STAGES].row;
    o_row.first      = side_r[LANE_STAGES].first;
    o_row.last       = side_r[LANE_STAGES].last;
    o_row.close      = side_r[LANE_STAGES].close;
    o_row.desc_valid = side_valid_r[LANE_STAGES] && side_r[LANE_STAGES].desc_valid;
    o_row.desc       = side_r[LANE_STAGES].desc;
    o_row.exp        = lane_exp;
    o_row.dot        = lane_dot;
  end

  assign o_busy = i_operand.valid || (side_valid_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_desc_on_tile_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row.valid |-> o_row.desc_valid == (o_row.first && o_row.row == '0));

endmodule
