// ============================================================================
// cpr_lut.sv  Table engine shared by the PPAs of both cores
// ============================================================================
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

  // Lookups, one port per core, each with one group of a beat a cycle
  input  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] i_req_valid,
  output logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] o_req_ready,
  input  func_e [LUT_PORTS-1:0]                 i_req_func,
  input  fi32_t [LUT_PORTS-1:0][LUT_LANES-1:0]  i_req_value,

  // Results, LUT_LAT cycles after the request was taken, to every port
  output logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] o_rsp_valid,
  output fi32_t [LUT_LANES-1:0]                 o_rsp_value
);

  typedef struct packed {
    logic                  valid;
    logic [LUT_PORT_W-1:0] port;
    logic [LUT_HALF_W-1:0] half;
  } group_ctl_t;

  // ==========================================================================
  // Lane grant
  // ==========================================================================
  // The lanes take one group a cycle. Ports that request together are
  // served in turn, so a port's group may wait. The sharing rule of the
  // PPAs keeps their requests in separate cycles, and the function stage
  // checks that every group it presents is taken.
  logic [LUT_PORT_W-1:0] port;
  logic [LUT_HALF_W-1:0] half;
  group_ctl_t            grant;

  if (LUT_PORTS == 2) begin : g_turn
    logic [LUT_PORTS-1:0] busy;
    logic                 turn_r;

    always_comb begin
      for (int p = 0; p < LUT_PORTS; p++) begin
        busy[p] = |i_req_valid[p];
      end
      port = (busy[0] && busy[1]) ? turn_r : busy[1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        turn_r <= 1'b0;
      end else if (busy[0] && busy[1]) begin
        turn_r <= !turn_r;
      end
    end
  end else if (LUT_PORTS == 1) begin : g_single
    assign port = '0;
  end else begin : g_unsupported
    $error("cpr_lut: one or two ports only");
  end

  always_comb begin
    half = '0;
    for (int h = LUT_GROUPS - 1; h >= 0; h--) begin
      if (i_req_valid[port][h]) half = LUT_HALF_W'(h);
    end
    grant = '{valid: |i_req_valid[port], port: port, half: half};

    o_req_ready = '0;
    o_req_ready[port][half] = 1'b1;
  end

  // ==========================================================================
  // Stage control
  // ==========================================================================
  // The function is needed up to the table read, where each lane takes its
  // own copy.
  group_ctl_t [LUT_LAT-1:0]     ctl_r;
  func_e      [LUT_READ_AT:0]   func_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r <= '0;
    end else begin
      ctl_r <= {ctl_r[LUT_LAT-2:0], grant};
    end
  end

  always_ff @(posedge i_clk) begin
    func_r <= {func_r[LUT_READ_AT-1:0], i_req_func[port]};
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
  // Table view
  // ==========================================================================
  // The function selects its table once for the eight lanes, in the cycle
  // that its values read the tables. Places past the entries and groups of
  // a shape are never read for it, so they keep the SiLU table, but the
  // knots past the last cell of a row must read as zero.
  lut_view_t view;

  always_comb begin
    for (int j = 0; j < VIEW_ENTRIES; j++) begin
      view.entry[j] = tables.entry[ENTRY_BASE[3]+j];
    end
    for (int j = 0; j < VIEW_GROUPS; j++) begin
      for (int k = 1; k < SHAPE_STRIDE[3]; k++) begin
        view.knot[j][k-1] = tables.slot[SLOT_BASE[3]+SHAPE_STRIDE[3]*j+k];
      end
    end

    case (func_r[LUT_READ_AT])
      FUNC_EXP: begin
        for (int j = 0; j < SHAPE_ENTRIES[0]; j++) begin
          view.entry[j] = tables.entry[ENTRY_BASE[0]+j];
        end
        for (int j = 0; j < SHAPE_GROUPS[0]; j++) begin
          view.knot[j] = '0;
          for (int k = 1; k < SHAPE_STRIDE[0]; k++) begin
            view.knot[j][k-1] = tables.slot[SLOT_BASE[0]+SHAPE_STRIDE[0]*j+k];
          end
        end
      end
      FUNC_RECIP: begin
        for (int j = 0; j < SHAPE_ENTRIES[1]; j++) begin
          view.entry[j] = tables.entry[ENTRY_BASE[1]+j];
        end
        for (int j = 0; j < SHAPE_GROUPS[1]; j++) begin
          view.knot[j] = '0;
          for (int k = 1; k < SHAPE_STRIDE[1]; k++) begin
            view.knot[j][k-1] = tables.slot[SLOT_BASE[1]+SHAPE_STRIDE[1]*j+k];
          end
        end
      end
      FUNC_RSQRT: begin
        for (int j = 0; j < SHAPE_ENTRIES[2]; j++) begin
          view.entry[j] = tables.entry[ENTRY_BASE[2]+j];
        end
        for (int j = 0; j < SHAPE_GROUPS[2]; j++) begin
          view.knot[j] = '0;
          for (int k = 1; k < SHAPE_STRIDE[2]; k++) begin
            view.knot[j][k-1] = tables.slot[SLOT_BASE[2]+SHAPE_STRIDE[2]*j+k];
          end
        end
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  for (genvar l = 0; l < LUT_LANES; l++) begin : g_lane
    cpr_lut_lane u_lane (
      .i_clk   (i_clk),
      .i_value (i_req_value[port][l]),
      .i_func  (func_r),
      .i_view  (view),
      .o_result(o_rsp_value[l])
    );
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  group_ctl_t done;

  always_comb begin
    done        = ctl_r[LUT_LAT-1];
    o_rsp_valid = '0;
    if (done.valid) begin
      o_rsp_valid[done.port][done.half] = 1'b1;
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
    for (int s = 0; s < LUT_READ_AT; s++) begin
      unread |= ctl_r[s].valid;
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
          $stable(i_req_value[p]));

      a_rsp_latency :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        taken[p][h] |-> ##LUT_LAT o_rsp_valid[p][h]);
    end

    a_one_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_req_valid[p]));
  end

  // Some group is taken in every cycle that a port requests
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_req_valid |-> accepted);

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
