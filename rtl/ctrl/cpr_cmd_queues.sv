// ============================================================================
// cpr_cmd_queues.sv  Engine command queues
// ============================================================================
module cpr_cmd_queues
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  // Issue side
  input  logic     i_dma_push_valid,
  output logic     o_dma_push_ready,
  input  logic     i_core_push_valid[NUM_CORES],
  output logic     o_core_push_ready[NUM_CORES],
  input  logic     i_tmu_push_valid,
  output logic     o_tmu_push_ready,
  input  tag_t     i_push_tag,
  input  cmd_raw_t i_push_cmd,

  // Engines
  output logic        o_dma_issue_valid,
  output dma_issue_t  o_dma_issue,
  input  logic        i_dma_issue_ready,
  output logic        o_core_issue_valid[NUM_CORES],
  output core_issue_t o_core_issue      [NUM_CORES],
  input  logic        i_core_issue_ready[NUM_CORES],
  output logic        o_tmu_issue_valid,
  output tmu_issue_t  o_tmu_issue,
  input  logic        i_tmu_issue_ready,

  // Commands taken by their engine
  output tag_event_t o_dma_started,
  output tag_event_t o_core_started[NUM_CORES],
  output tag_event_t o_tmu_started
);

  localparam int unsigned ISSUE_W = TAG_W + CMD_W;

  // ==========================================================================
  // DMA
  // ==========================================================================
  logic [ISSUE_W-1:0] dma_data;

  /* verilator lint_off PINCONNECTEMPTY */
  cpr_fifo #(
    .WIDTH(ISSUE_W),
    .DEPTH(DMA_QUEUE_DEPTH)
  ) u_dma_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_push_valid(i_dma_push_valid),
    .o_push_ready(o_dma_push_ready),
    .i_push_data ({i_push_tag, i_push_cmd}),
    .o_pop_valid (o_dma_issue_valid),
    .i_pop_ready (i_dma_issue_ready),
    .o_pop_data  (dma_data),
    .o_count     ()
  );

  assign o_dma_issue         = dma_issue_t'(dma_data);
  assign o_dma_started.valid = o_dma_issue_valid && i_dma_issue_ready;
  assign o_dma_started.tag   = o_dma_issue.tag;

  // ==========================================================================
  // Cores
  // ==========================================================================
  logic [NUM_CORES-1:0][ISSUE_W-1:0] core_data;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core

    cpr_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(CORE_QUEUE_DEPTH)
    ) u_core_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_core_push_valid[c]),
      .o_push_ready(o_core_push_ready[c]),
      .i_push_data ({i_push_tag, i_push_cmd}),
      .o_pop_valid (o_core_issue_valid[c]),
      .i_pop_ready (i_core_issue_ready[c]),
      .o_pop_data  (core_data[c]),
      .o_count     ()
    );

    assign o_core_issue[c] = core_issue_t'(core_data[c]);

    a_core_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_core_issue_valid[c] && !i_core_issue_ready[c] |=>
      o_core_issue_valid[c] && $stable(
      core_data[c]
    ));

    a_core_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_push_valid[c] |-> o_core_push_ready[c] && !i_flush);
    assign o_core_started[c].valid = o_core_issue_valid[c] && i_core_issue_ready[c];
    assign o_core_started[c].tag   = o_core_issue[c].tag;
  end

  // ==========================================================================
  // Tensor unit
  // ==========================================================================
  logic [ISSUE_W-1:0] tmu_data;

  cpr_fifo #(
    .WIDTH(ISSUE_W),
    .DEPTH(TMU_QUEUE_DEPTH)
  ) u_tmu_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_push_valid(i_tmu_push_valid),
    .o_push_ready(o_tmu_push_ready),
    .i_push_data ({i_push_tag, i_push_cmd}),
    .o_pop_valid (o_tmu_issue_valid),
    .i_pop_ready (i_tmu_issue_ready),
    .o_pop_data  (tmu_data),
    .o_count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_tmu_issue         = tmu_issue_t'(tmu_data);
  assign o_tmu_started.valid = o_tmu_issue_valid && i_tmu_issue_ready;
  assign o_tmu_started.tag   = o_tmu_issue.tag;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_dma_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_dma_issue_valid && !i_dma_issue_ready |=> o_dma_issue_valid && $stable(
    dma_data
  ));

  a_tmu_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_tmu_issue_valid && !i_tmu_issue_ready |=> o_tmu_issue_valid && $stable(
    tmu_data
  ));

  a_dma_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_push_valid |-> o_dma_push_ready && !i_flush);

  a_tmu_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tmu_push_valid |-> o_tmu_push_ready && !i_flush);

endmodule
