// ============================================================================
// cpr_cmd_sync.sv  Sync counters
// ============================================================================
module cpr_cmd_sync
  import cpr_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic                               i_wr_valid,
  input  logic [              SYNC_ID_W-1:0] i_wr_id,
  input  logic [             SYNC_CNT_W-1:0] i_wr_data,
  output logic [NUM_SYNC_IDS*SYNC_CNT_W-1:0] o_count
);

  logic [SYNC_CNT_W-1:0] count_r[NUM_SYNC_IDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        count_r[i] <= '0;
      end
    end else if (i_wr_valid) begin
      count_r[i_wr_id] <= i_wr_data;
    end
  end

  for (genvar i = 0; i < NUM_SYNC_IDS; i++) begin : g_count
    assign o_count[i*SYNC_CNT_W+:SYNC_CNT_W] = count_r[i];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_x_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
    i_wr_valid
  ) && (!i_wr_valid || !$isunknown(
    i_wr_id
  )));

endmodule
