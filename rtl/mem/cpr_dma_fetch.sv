// ============================================================================
// cpr_dma_fetch.sv  Command fetch bursts on the read path
// ============================================================================
module cpr_dma_fetch
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_rst_n,

  // Fetch requests
  input  fetch_req_t       i_fetch_req,
  output logic             o_fetch_req_ready,

  // Bursts to the read path
  output logic             o_burst_valid,
  output dma_fetch_burst_t o_burst,
  input  logic             i_burst_ready,

  // Retired fetch bursts
  input  logic             i_burst_done,
  input  axi_id_t          i_next_id,
  output logic             o_active
);

  localparam int unsigned BEATS_PER_CMD = CMD_BYTES / WORD_BYTES;
  localparam int unsigned OUT_W = $clog2(AXI_MAX_RD + 1);
  localparam int unsigned CMDS_W = $bits(i_fetch_req.cmds);

  typedef logic [FETCH_BEATS_W-1:0] fbeats_t;

  // ==========================================================================
  // Request state
  // ==========================================================================
  logic               active_r;
  beat_addr_t         beat_r;
  fbeats_t            remain_r;
  axi_id_t            id_r;
  logic [OUT_W-1:0]   out_r;

  logic [LEN_W:0]     to_boundary;
  logic               short_req;
  logic               take;
  logic               handshake;

  assign o_fetch_req_ready = i_rst_n && !active_r;
  assign take              = i_fetch_req.valid && o_fetch_req_ready;
  assign handshake         = o_burst_valid && i_burst_ready;

  assign to_boundary = (LEN_W + 1)'(AXI_MAX_BEATS) - {1'b0, beat_r[LEN_W-1:0]};
  assign short_req   = remain_r <= fbeats_t'(to_boundary);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (take) begin
      active_r <= 1'b1;
    end else if (handshake && short_req) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      beat_r   <= i_fetch_req.addr[AXI_ADDR_W-1:WORD_OFS_W];
      remain_r <= fbeats_t'(i_fetch_req.cmds) * fbeats_t'(BEATS_PER_CMD);
    end else if (handshake) begin
      beat_r   <= {beat_r[BEAT_ADDR_W-1:LEN_W] + 1'b1, LEN_W'(0)};
      remain_r <= remain_r - fbeats_t'(to_boundary);
    end
  end

  // ==========================================================================
  // Fetch ID
  // ==========================================================================
  // Every fetch burst in flight shares one ID, so that responses come back in
  // request order. With none in flight the next row ID is borrowed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else begin
      out_r <= out_r + OUT_W'(handshake) - OUT_W'(i_burst_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (handshake) begin
      id_r <= o_burst.id;
    end
  end

  assign o_burst_valid = active_r;
  assign o_burst.beat  = beat_r;
  assign o_burst.len   = short_req ? len_t'(remain_r - 1'b1) : len_t'(to_boundary - 1'b1);
  assign o_burst.id    = (out_r != '0) ? id_r : i_next_id;
  assign o_burst.last  = short_req;
  assign o_active      = active_r || (out_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  a_req_aligned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> i_fetch_req.addr[$clog2(CMD_BYTES)-1:0] == '0 &&
             i_fetch_req.cmds != '0 && i_fetch_req.cmds <= CMDS_W'(FETCH_MAX_CMDS));

  a_req_page : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> in_page(i_fetch_req.addr[WORD_OFS_W+:PAGE_OFS_W],
                     AXI_LEN_W'(i_fetch_req.cmds * (CMD_BYTES / WORD_BYTES) - 1)));

  a_out_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_r <= OUT_W'(AXI_MAX_RD));

  a_done_live : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_done |-> out_r != '0);
  // verilog_format: on

endmodule
