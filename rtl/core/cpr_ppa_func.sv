// ============================================================================
// cpr_ppa_func.sv  PPA function stage on the shared table engine
// ============================================================================
module cpr_ppa_func
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_lut_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Beat in, and its results LUT_LAT + LUT_GROUPS - 1 cycles later
  input  logic                    i_valid,
  input  func_e                   i_func,
  input  fi32_t [DRAIN_LANES-1:0] i_value,
  output fi32_t [DRAIN_LANES-1:0] o_value,

  // Lookup port of the table engine
  output logic  [LUT_GROUPS-1:0] o_req_valid,
  input  logic  [LUT_GROUPS-1:0] i_req_ready,
  output func_e                  o_req_func,
  output fi32_t [LUT_LANES-1:0]  o_req_value,
  input  logic  [LUT_GROUPS-1:0] i_rsp_valid,
  input  fi32_t [LUT_LANES-1:0]  i_rsp_value
);

  // ==========================================================================
  // Request and results
  // ==========================================================================
  // The engine takes one group of a beat a cycle. The upper group is
  // presented one cycle after the lower one, and the lower group's result is
  // held one cycle, so every beat takes the same number of cycles. Beats
  // come at least two cycles apart, so the port presents one group a cycle.
  if (LUT_GROUPS == 1) begin : g_one
    assign o_req_valid = i_valid;
    assign o_req_func  = i_func;
    assign o_req_value = i_value;
    assign o_value     = i_rsp_value;
  end else if (LUT_GROUPS == 2) begin : g_two
    logic                  upper_valid_r;
    func_e                 upper_func_r;
    fi32_t [LUT_LANES-1:0] upper_value_r;
    fi32_t [LUT_LANES-1:0] lower_result_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        upper_valid_r <= 1'b0;
      end else begin
        upper_valid_r <= i_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      upper_func_r   <= i_func;
      upper_value_r  <= i_value[LUT_LANES+:LUT_LANES];
      lower_result_r <= i_rsp_value;
    end

    assign o_req_valid = {upper_valid_r, i_valid};
    assign o_req_func  = upper_valid_r ? upper_func_r : i_func;
    assign o_req_value = upper_valid_r ? upper_value_r : i_value[0+:LUT_LANES];
    assign o_value     = {i_rsp_value, lower_result_r};

`ifndef SYNTHESIS
    a_beat_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && upper_valid_r));
`endif
  end else begin : g_unsupported
    $error("cpr_ppa_func: one or two lane groups only");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The sharing rule of the PPAs keeps every presented group taken in its
  // cycle
  a_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_req_valid & ~i_req_ready) == '0);

  for (genvar g = 0; g < LUT_GROUPS; g++) begin : g_rsp_check
    a_rsp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid[g] |-> ##LUT_LAT i_rsp_valid[g]);
  end
`endif

endmodule
