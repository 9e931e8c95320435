// ============================================================================
// dma_ports.sv  DMA ports with the completion tag masked by valid
// ============================================================================
module dma_ports
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  output logic [AXI_ID_W-1:0]   o_axi_awid,
  output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
  output logic [7:0]            o_axi_awlen,
  output logic [2:0]            o_axi_awsize,
  output logic [1:0]            o_axi_awburst,
  output logic                  o_axi_awlock,
  output logic [3:0]            o_axi_awcache,
  output logic [2:0]            o_axi_awprot,
  output logic                  o_axi_awvalid,
  input  logic                  i_axi_awready,
  output logic [AXI_DATA_W-1:0] o_axi_wdata,
  output logic [AXI_STRB_W-1:0] o_axi_wstrb,
  output logic                  o_axi_wlast,
  output logic                  o_axi_wvalid,
  input  logic                  i_axi_wready,
  input  logic [AXI_ID_W-1:0]   i_axi_bid,
  input  logic [1:0]            i_axi_bresp,
  input  logic                  i_axi_bvalid,
  output logic                  o_axi_bready,
  output logic [AXI_ID_W-1:0]   o_axi_arid,
  output logic [AXI_ADDR_W-1:0] o_axi_araddr,
  output logic [7:0]            o_axi_arlen,
  output logic [2:0]            o_axi_arsize,
  output logic [1:0]            o_axi_arburst,
  output logic                  o_axi_arlock,
  output logic [3:0]            o_axi_arcache,
  output logic [2:0]            o_axi_arprot,
  output logic                  o_axi_arvalid,
  input  logic                  i_axi_arready,
  input  logic [AXI_ID_W-1:0]   i_axi_rid,
  input  logic [AXI_DATA_W-1:0] i_axi_rdata,
  input  logic [1:0]            i_axi_rresp,
  input  logic                  i_axi_rlast,
  input  logic                  i_axi_rvalid,
  output logic                  o_axi_rready,
  input  logic                  i_issue_valid,
  input  dma_issue_t            i_issue,
  output logic                  o_issue_ready,
  input  fetch_req_t            i_fetch_req,
  output logic                  o_fetch_req_ready,
  output fetch_rsp_t            o_fetch_rsp,
  output gb_wr_req_t            o_gb_wr_req,
  input  logic                  i_gb_wr_ready,
  input  logic                  i_gb_wr_done,
  output gb_rd_req_t            o_gb_rd_req,
  input  logic                  i_gb_rd_ready,
  input  gb_rd_rsp_t            i_gb_rd_rsp,
  output tag_event_t            o_release,
  output tag_event_t            o_complete,
  output axi_err_t              o_err,
  input  logic                  i_abort,
  input  logic                  i_abort_done,
  input  logic                  i_stop_req,
  output logic                  o_idle,
  output logic                  o_busy,
  output logic                  o_stall
);

  tag_event_t complete;

  cpr_dma u_dma (
    .o_complete(complete),
    .*
  );

  // The tag of a cycle without a completion carries no meaning
  assign o_complete.valid = complete.valid;
  assign o_complete.tag   = complete.tag & {TAG_W{complete.valid}};

endmodule
