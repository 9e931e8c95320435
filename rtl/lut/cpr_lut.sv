// ============================================================================
// cpr_lut.sv  Table engine shared by the PPAs of both cores
// ============================================================================
// Not yet instantiated: the function stage of the PPA, the table load from
// core 0 and the table pseudo-region of the scoreboard are added when the
// engine is integrated.
module cpr_lut
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_lut_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Table load, one word a cycle
  input logic  i_load_valid,
  input logic  i_load_first,
  input func_e i_load_func,
  input word_t i_load_data,

  // Lookups, one port per core and one valid and ready per group of lanes
  input  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] i_req_valid,
  output logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] o_req_ready,
  input  func_e [LUT_PORTS-1:0]                 i_req_func,
  input  fi32_t [LUT_PORTS-1:0][LUT_LANES-1:0]  i_req_value,

  // Results, LUT_LAT cycles after the request was taken
  output logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] o_rsp_valid,
  output fi32_t [LUT_PORTS-1:0][LUT_LANES-1:0]  o_rsp_value
);

  typedef struct packed {
    logic                  valid;
    logic [LUT_PORT_W-1:0] port;
    logic [LUT_HALF_W-1:0] half;
    func_e                 func;
  } group_ctl_t;

  // ==========================================================================
  // Lane grant
  // ==========================================================================
  // A single requesting port has every group it presents taken, each on its
  // own lanes. When both ports request, group g of the lanes serves port g
  // and takes that port's lowest waiting group, so a full beat of each port
  // passes in two cycles, eight values at a time.
  group_ctl_t [LUT_GROUPS-1:0]                 grant;
  fi32_t      [LUT_GROUPS-1:0][LUT_GROUP-1:0] source;

  if (LUT_PORTS == 2 && LUT_GROUPS == 2) begin : g_shared
    logic [1:0] busy;
    logic [1:0] low_half;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        busy[p]     = |i_req_valid[p];
        low_half[p] = !i_req_valid[p][0];
      end
      for (int g = 0; g < 2; g++) begin
        if (busy[0] && busy[1]) begin
          grant[g] = '{valid: 1'b1, port: 1'(g), half: low_half[g], func: i_req_func[g]};
        end else begin
          grant[g] = '{valid: i_req_valid[busy[1]][g], port: busy[1], half: 1'(g),
                       func: i_req_func[busy[1]]};
        end
      end
      for (int p = 0; p < 2; p++) begin
        for (int h = 0; h < 2; h++) begin
          o_req_ready[p][h] = !(busy[0] && busy[1]) || (low_half[p] == 1'(h));
        end
      end
      for (int g = 0; g < 2; g++) begin
        source[g] = i_req_value[grant[g].port][grant[g].half*LUT_GROUP+:LUT_GROUP];
      end
    end
  end else if (LUT_PORTS == 1) begin : g_single
    always_comb begin
      for (int g = 0; g < LUT_GROUPS; g++) begin
        grant[g] = '{valid: i_req_valid[0][g], port: '0, half: LUT_HALF_W'(g),
                     func: i_req_func[0]};
        source[g] = i_req_value[0][g*LUT_GROUP+:LUT_GROUP];
      end
      o_req_ready = '1;
    end
  end else begin : g_unsupported
    $error("cpr_lut: no lane grant for this number of ports and groups");
  end

  // ==========================================================================
  // Stage control per group
  // ==========================================================================
  group_ctl_t [LUT_GROUPS-1:0][LUT_LAT-1:0] ctl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r <= '0;
    end else begin
      for (int g = 0; g < LUT_GROUPS; g++) begin
        ctl_r[g] <= {ctl_r[g][LUT_LAT-2:0], grant[g]};
      end
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================
  lut_tables_t tables;
  logic        loading;

  cpr_lut_table u_table (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load_valid(i_load_valid),
    .i_load_first(i_load_first),
    .i_load_func (i_load_func),
    .i_load_data (i_load_data),
    .o_loading   (loading),
    .o_tables    (tables)
  );

  // ==========================================================================
  // Table view per group
  // ==========================================================================
  // The function of a group selects its table once for the eight lanes, in
  // the cycle that its values read the tables. Places past the entries and
  // groups of a shape are never read for it, so they keep the SiLU table,
  // but the knots past the last cell of a row must read as zero.
  lut_view_t [LUT_GROUPS-1:0] view;

  always_comb begin
    for (int g = 0; g < LUT_GROUPS; g++) begin
      for (int j = 0; j < 16; j++) begin
        view[g].entry[j] = tables.entry[ENTRY_BASE[3]+j];
        for (int k = 1; k < 8; k++) begin
          view[g].knot[j][k-1] = tables.slot[SLOT_BASE[3]+8*j+k];
        end
      end

      case (ctl_r[g][LUT_READ_AT].func)
        FUNC_EXP: begin
          for (int j = 0; j < 4; j++) begin
            view[g].entry[j] = tables.entry[ENTRY_BASE[0]+j];
          end
          for (int j = 0; j < 2; j++) begin
            view[g].knot[j] = '0;
            for (int k = 1; k < 4; k++) begin
              view[g].knot[j][k-1] = tables.slot[SLOT_BASE[0]+4*j+k];
            end
          end
        end
        FUNC_RECIP: begin
          for (int j = 0; j < 4; j++) begin
            view[g].entry[j] = tables.entry[ENTRY_BASE[1]+j];
            view[g].knot[j]  = '0;
            for (int k = 1; k < 4; k++) begin
              view[g].knot[j][k-1] = tables.slot[SLOT_BASE[1]+4*j+k];
            end
          end
        end
        FUNC_RSQRT: begin
          for (int j = 0; j < 8; j++) begin
            view[g].entry[j] = tables.entry[ENTRY_BASE[2]+j];
            view[g].knot[j]  = '0;
            view[g].knot[j][0] = tables.slot[SLOT_BASE[2]+2*j+1];
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  fi32_t [LUT_GROUPS-1:0][LUT_GROUP-1:0] result;

  for (genvar g = 0; g < LUT_GROUPS; g++) begin : g_group
    func_e [2:0] stage_func;

    always_comb begin
      for (int s = 0; s < 3; s++) begin
        stage_func[s] = ctl_r[g][s].func;
      end
    end

    for (genvar l = 0; l < LUT_GROUP; l++) begin : g_lane
      cpr_lut_lane u_lane (
        .i_clk   (i_clk),
        .i_value (source[g][l]),
        .i_func  (stage_func),
        .i_view  (view[g]),
        .o_result(result[g][l])
      );
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  // Half h of a port is served by group h, except when both ports request:
  // group p then serves port p in either half. Only the two crossed halves
  // need a select.
  group_ctl_t [LUT_GROUPS-1:0] done;

  always_comb begin
    o_rsp_valid = '0;
    for (int g = 0; g < LUT_GROUPS; g++) begin
      done[g] = ctl_r[g][LUT_LAT-1];
      if (done[g].valid) begin
        o_rsp_valid[done[g].port][done[g].half] = 1'b1;
      end
    end
  end

  if (LUT_PORTS == 2 && LUT_GROUPS == 2) begin : g_cross
    logic [1:0] crossed;

    always_comb begin
      for (int g = 0; g < 2; g++) begin
        crossed[g] = done[g].valid && (LUT_HALF_W'(done[g].port) != done[g].half);
      end
      for (int p = 0; p < 2; p++) begin
        for (int h = 0; h < 2; h++) begin
          o_rsp_value[p][h*LUT_GROUP+:LUT_GROUP] = (p != h && crossed[p]) ? result[p] : result[h];
        end
      end
    end
  end else begin : g_direct
    always_comb begin
      for (int p = 0; p < LUT_PORTS; p++) begin
        for (int h = 0; h < LUT_GROUPS; h++) begin
          o_rsp_value[p][h*LUT_GROUP+:LUT_GROUP] = result[h];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [LUT_PORTS-1:0][LUT_GROUPS-1:0] taken;
  logic                                 accepted;
  logic                                 unread;

  always_comb begin
    taken    = i_req_valid & o_req_ready;
    accepted = |taken;
    unread   = 1'b0;
    for (int g = 0; g < LUT_GROUPS; g++) begin
      for (int s = 0; s < LUT_READ_AT; s++) begin
        unread |= ctl_r[g][s].valid;
      end
    end
  end

  for (genvar p = 0; p < LUT_PORTS; p++) begin : g_port_check
    a_func :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |i_req_valid[p] |-> i_req_func[p] inside {FUNC_EXP, FUNC_RECIP, FUNC_RSQRT, FUNC_SILU});

    for (genvar h = 0; h < LUT_GROUPS; h++) begin : g_half_check
      a_valid_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[p][h] && !o_req_ready[p][h] |=>
          i_req_valid[p][h] && $stable(i_req_func[p]) &&
          $stable(i_req_value[p][h*LUT_GROUP+:LUT_GROUP]));

      a_rsp_latency :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        taken[p][h] |-> ##LUT_LAT o_rsp_valid[p][h]);
    end

    // Every busy port moves at least one group a cycle
    a_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |i_req_valid[p] |-> |taken[p]);
  end

  // A table word must not change the tables under a lookup that was taken
  // and has not read them, nor may a lookup be taken during a partial load
  a_load_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid |-> !unread);

  a_lookup_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accepted |-> !loading);
`endif

endmodule
