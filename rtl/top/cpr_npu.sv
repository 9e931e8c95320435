// ============================================================================
// cpr_npu.sv  Cupar-NPU top level
// ============================================================================
module cpr_npu
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_lut_pkg::*;
#(
  parameter int unsigned P_BLOCK     = cpr_pkg::BLOCK,
  parameter int unsigned P_NUM_CORES = cpr_pkg::NUM_CORES,
  parameter int unsigned P_NUM_BANKS = cpr_pkg::NUM_BANKS,
  parameter int unsigned P_NUM_RINGS = cpr_pkg::NUM_RINGS
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // APB4 slave
  input  logic                    i_apb_psel,
  input  logic                    i_apb_penable,
  input  logic                    i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]   i_apb_paddr,
  input  logic [APB_DATA_W-1:0]   i_apb_pwdata,
  input  logic [APB_STRB_W-1:0]   i_apb_pstrb,
  input  logic [APB_PROT_W-1:0]   i_apb_pprot,
  output logic                    o_apb_pready,
  output logic [APB_DATA_W-1:0]   o_apb_prdata,
  output logic                    o_apb_pslverr,

  // AXI4 master, write address
  output logic [AXI_ID_W-1:0]     o_axi_awid,
  output logic [AXI_ADDR_W-1:0]   o_axi_awaddr,
  output logic [AXI_LEN_W-1:0]    o_axi_awlen,
  output logic [AXI_SIZE_W-1:0]   o_axi_awsize,
  output logic [AXI_BURST_W-1:0]  o_axi_awburst,
  output logic                    o_axi_awlock,
  output logic [AXI_CACHE_W-1:0]  o_axi_awcache,
  output logic [AXI_PROT_W-1:0]   o_axi_awprot,
  output logic                    o_axi_awvalid,
  input  logic                    i_axi_awready,

  // AXI4 master, write data
  output logic [AXI_DATA_W-1:0]   o_axi_wdata,
  output logic [AXI_STRB_W-1:0]   o_axi_wstrb,
  output logic                    o_axi_wlast,
  output logic                    o_axi_wvalid,
  input  logic                    i_axi_wready,

  // AXI4 master, write response
  input  logic [AXI_ID_W-1:0]     i_axi_bid,
  input  logic [AXI_RESP_W-1:0]   i_axi_bresp,
  input  logic                    i_axi_bvalid,
  output logic                    o_axi_bready,

  // AXI4 master, read address
  output logic [AXI_ID_W-1:0]     o_axi_arid,
  output logic [AXI_ADDR_W-1:0]   o_axi_araddr,
  output logic [AXI_LEN_W-1:0]    o_axi_arlen,
  output logic [AXI_SIZE_W-1:0]   o_axi_arsize,
  output logic [AXI_BURST_W-1:0]  o_axi_arburst,
  output logic                    o_axi_arlock,
  output logic [AXI_CACHE_W-1:0]  o_axi_arcache,
  output logic [AXI_PROT_W-1:0]   o_axi_arprot,
  output logic                    o_axi_arvalid,
  input  logic                    i_axi_arready,

  // AXI4 master, read data
  input  logic [AXI_ID_W-1:0]     i_axi_rid,
  input  logic [AXI_DATA_W-1:0]   i_axi_rdata,
  input  logic [AXI_RESP_W-1:0]   i_axi_rresp,
  input  logic                    i_axi_rlast,
  input  logic                    i_axi_rvalid,
  output logic                    o_axi_rready,

  // Interrupt
  output logic                    o_irq,

  // Outbound sync
  output logic                    o_sync_out_req,
  output logic [SYNC_ID_W-1:0]    o_sync_out_id,
  output logic [SYNC_PEER_W-1:0]  o_sync_out_peer,
  input  logic                    i_sync_out_ack,

  // Inbound sync
  input  logic                    i_sync_in_req,
  input  logic [SYNC_ID_W-1:0]    i_sync_in_id,
  output logic                    o_sync_in_ack,

  // Quiesce
  input  logic                    i_stop_req,
  output logic                    o_idle_ack
);

  // ==========================================================================
  // Build check
  // ==========================================================================
  // The packages fix every width, so the parameters only document the build
  // and must agree with them.
  if (P_BLOCK != BLOCK || P_NUM_CORES != NUM_CORES || P_NUM_BANKS != NUM_BANKS ||
      P_NUM_RINGS != NUM_RINGS) begin : g_param_mismatch
    $error("cpr_npu parameters disagree with cpr_pkg");
  end

  localparam int unsigned NUM_ENGINES = 5 + 2 * NUM_CORES;

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  ring_cfg_t    ring_cfg      [NUM_RINGS];
  ring_status_t ring_status   [NUM_RINGS];
  logic [NUM_RINGS-1:0]   ring_ptr_load;
  logic [RING_PTR_W-1:0]  ring_ptr_value;
  logic                   host_abort;
  logic [NUM_RINGS-1:0]   job_done;
  logic                   fence_irq;
  logic                   err_valid;
  err_entry_t             err_entry;
  logic [NUM_SYNC_IDS*SYNC_CNT_W-1:0] sync_count;
  logic                   sync_wr_valid;
  logic [SYNC_ID_W-1:0]   sync_wr_id;
  logic [SYNC_CNT_W-1:0]  sync_wr_data;
  logic                   sync_out_empty;
  logic [NUM_ENGINES-1:0] engine_busy;
  logic [NUM_ENGINES-1:0] engine_stall;
  logic                   cmd_busy;
  logic                   cmd_stall;

  fetch_req_t   fetch_req;
  logic         fetch_req_ready;
  fetch_rsp_t   fetch_rsp;

  logic         dma_issue_valid;
  logic         dma_issue_ready;
  dma_issue_t   dma_issue;
  tag_event_t   dma_release;
  tag_event_t   dma_complete;
  axi_err_t     dma_err;
  logic         dma_busy;
  logic         dma_stall;

  logic         core_issue_valid [NUM_CORES];
  logic         core_issue_ready [NUM_CORES];
  core_issue_t  core_issue       [NUM_CORES];
  tag_event_t   core_release     [NUM_CORES];
  tag_event_t   core_complete    [NUM_CORES];
  logic         core_busy        [NUM_CORES];
  logic         core_stall       [NUM_CORES];
  logic         ppa_busy         [NUM_CORES];
  logic         ppa_stall        [NUM_CORES];
  logic [NUM_CORES-1:0] red_busy;
  logic                 red_stall;
  logic [NUM_CORES-1:0] lut_busy;
  logic [NUM_CORES-1:0] lut_stall;

  logic         tmu_issue_valid;
  tmu_issue_t   tmu_issue;
  logic         tmu_issue_ready;
  tag_event_t   tmu_release;
  tag_event_t   tmu_complete;
  logic         tmu_busy;
  logic         tmu_stall;

  logic         abort;
  logic         abort_done;

  logic         apb_pready;
  logic         irq;
  logic         axi_awvalid;
  logic         axi_wvalid;
  logic         axi_bready;
  logic         axi_arvalid;
  logic         axi_rready;
  logic         sync_out_req;
  logic         sync_in_ack;

  gb_rd_req_t [GB_RD_PORTS-1:0] gb_rd_req;
  logic       [GB_RD_PORTS-1:0] gb_rd_ready;
  gb_rd_rsp_t [GB_RD_PORTS-1:0] gb_rd_rsp;
  gb_wr_req_t [GB_WR_PORTS-1:0] gb_wr_req;
  logic       [GB_WR_PORTS-1:0] gb_wr_ready;
  logic       [GB_WR_PORTS-1:0] gb_wr_done;

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The reset input is registered before it fans out to every control flop,
  // so that its input delay and the reset tree do not share one cycle. The
  // units enter reset one cycle after the input falls and leave it two
  // cycles after the input rises, so that a reset of a single input cycle
  // still holds them for two. Their assertions, which sample the state of the
  // cycle before, would otherwise see the last valid of before the reset at
  // the edge that releases it. An APB access needs a setup cycle first, so
  // one in the first cycle after reset still completes normally.
  logic rst_n_q;
  logic unit_rst_n_r;
  logic port_rst_n;
  logic unit_port_n;

  always_ff @(posedge i_clk) begin
    rst_n_q      <= i_rst_n;
    unit_rst_n_r <= i_rst_n && rst_n_q;
  end

  // The register block also sees the input at once, so that an APB access
  // that its master abandons at reset is never taken. Its reset fan-out is
  // small enough for the input delay.
  assign port_rst_n = rst_n_q && i_rst_n;

  // ==========================================================================
  // Handshake outputs
  // ==========================================================================
  // Registered outputs still hold their last value in the first cycle of a
  // synchronous reset, and the units behind them leave reset after the
  // input rises. Gating each output with the input and the reset of the
  // block that drives it keeps every port quiet until that block has left
  // reset, after a reset of a single cycle too.
  assign unit_port_n = i_rst_n && unit_rst_n_r;

  assign o_apb_pready   = apb_pready && port_rst_n;
  assign o_irq          = irq && port_rst_n;
  assign o_axi_awvalid  = axi_awvalid && unit_port_n;
  assign o_axi_wvalid   = axi_wvalid && unit_port_n;
  assign o_axi_bready   = axi_bready && unit_port_n;
  assign o_axi_arvalid  = axi_arvalid && unit_port_n;
  assign o_axi_rready   = axi_rready && unit_port_n;
  assign o_sync_out_req = sync_out_req && unit_port_n;
  assign o_sync_in_ack  = sync_in_ack && unit_port_n;

  // ==========================================================================
  // Registers
  // ==========================================================================
  cpr_csr #(
    .NUM_ENGINES (NUM_ENGINES)
  ) u_csr (
    .i_clk            (i_clk),
    .i_rst_n          (port_rst_n),
    .i_psel           (i_apb_psel),
    .i_penable        (i_apb_penable),
    .i_pwrite         (i_apb_pwrite),
    .i_paddr          (i_apb_paddr),
    .i_pwdata         (i_apb_pwdata),
    .i_pstrb          (i_apb_pstrb),
    .i_pprot          (i_apb_pprot),
    .o_pready         (apb_pready),
    .o_prdata         (o_apb_prdata),
    .o_pslverr        (o_apb_pslverr),
    .o_ring_cfg       (ring_cfg),
    .i_ring_status    (ring_status),
    .o_ring_ptr_load  (ring_ptr_load),
    .o_ring_ptr_value (ring_ptr_value),
    .o_host_abort     (host_abort),
    .i_job_done       (job_done),
    .i_fence_irq      (fence_irq),
    .i_err_valid      (err_valid),
    .i_err_entry      (err_entry),
    .i_sync_count     (sync_count),
    .o_sync_wr_valid  (sync_wr_valid),
    .o_sync_wr_id     (sync_wr_id),
    .o_sync_wr_data   (sync_wr_data),
    .i_sync_out_empty (sync_out_empty),
    .i_engine_busy    (engine_busy),
    .i_engine_stall   (engine_stall),
    .i_idle           (o_idle_ack),
    .o_irq            (irq)
  );

  // ==========================================================================
  // Command processor
  // ==========================================================================
  cpr_cmd u_cmd (
    .i_clk              (i_clk),
    .i_rst_n            (unit_rst_n_r),
    .i_ring_cfg         (ring_cfg),
    .o_ring_status      (ring_status),
    .i_ring_ptr_load    (ring_ptr_load),
    .i_ring_ptr_value   (ring_ptr_value),
    .i_host_abort       (host_abort),
    .o_job_done         (job_done),
    .o_fence_irq        (fence_irq),
    .o_err_valid        (err_valid),
    .o_err_entry        (err_entry),
    .o_fetch_req        (fetch_req),
    .i_fetch_req_ready  (fetch_req_ready),
    .i_fetch_rsp        (fetch_rsp),
    .o_dma_issue_valid  (dma_issue_valid),
    .o_dma_issue        (dma_issue),
    .i_dma_issue_ready  (dma_issue_ready),
    .i_dma_release      (dma_release),
    .i_dma_complete     (dma_complete),
    .i_dma_err          (dma_err),
    .o_core_issue_valid (core_issue_valid),
    .o_core_issue       (core_issue),
    .i_core_issue_ready (core_issue_ready),
    .i_core_release     (core_release),
    .i_core_complete    (core_complete),
    .o_tmu_issue_valid  (tmu_issue_valid),
    .o_tmu_issue        (tmu_issue),
    .i_tmu_issue_ready  (tmu_issue_ready),
    .i_tmu_release      (tmu_release),
    .i_tmu_complete     (tmu_complete),
    .o_abort            (abort),
    .o_abort_done       (abort_done),
    .o_sync_out_req     (sync_out_req),
    .o_sync_out_id      (o_sync_out_id),
    .o_sync_out_peer    (o_sync_out_peer),
    .i_sync_out_ack     (i_sync_out_ack),
    .i_sync_in_req      (i_sync_in_req),
    .i_sync_in_id       (i_sync_in_id),
    .o_sync_in_ack      (sync_in_ack),
    .o_sync_count       (sync_count),
    .o_sync_out_empty   (sync_out_empty),
    .i_sync_wr_valid    (sync_wr_valid),
    .i_sync_wr_id       (sync_wr_id),
    .i_sync_wr_data     (sync_wr_data),
    .o_busy             (cmd_busy),
    .o_stall            (cmd_stall)
  );

  // ==========================================================================
  // DMA
  // ==========================================================================
  cpr_dma u_dma (
    .i_clk             (i_clk),
    .i_rst_n           (unit_rst_n_r),
    .o_axi_awid        (o_axi_awid),
    .o_axi_awaddr      (o_axi_awaddr),
    .o_axi_awlen       (o_axi_awlen),
    .o_axi_awsize      (o_axi_awsize),
    .o_axi_awburst     (o_axi_awburst),
    .o_axi_awlock      (o_axi_awlock),
    .o_axi_awcache     (o_axi_awcache),
    .o_axi_awprot      (o_axi_awprot),
    .o_axi_awvalid     (axi_awvalid),
    .i_axi_awready     (i_axi_awready),
    .o_axi_wdata       (o_axi_wdata),
    .o_axi_wstrb       (o_axi_wstrb),
    .o_axi_wlast       (o_axi_wlast),
    .o_axi_wvalid      (axi_wvalid),
    .i_axi_wready      (i_axi_wready),
    .i_axi_bid         (i_axi_bid),
    .i_axi_bresp       (i_axi_bresp),
    .i_axi_bvalid      (i_axi_bvalid),
    .o_axi_bready      (axi_bready),
    .o_axi_arid        (o_axi_arid),
    .o_axi_araddr      (o_axi_araddr),
    .o_axi_arlen       (o_axi_arlen),
    .o_axi_arsize      (o_axi_arsize),
    .o_axi_arburst     (o_axi_arburst),
    .o_axi_arlock      (o_axi_arlock),
    .o_axi_arcache     (o_axi_arcache),
    .o_axi_arprot      (o_axi_arprot),
    .o_axi_arvalid     (axi_arvalid),
    .i_axi_arready     (i_axi_arready),
    .i_axi_rid         (i_axi_rid),
    .i_axi_rdata       (i_axi_rdata),
    .i_axi_rresp       (i_axi_rresp),
    .i_axi_rlast       (i_axi_rlast),
    .i_axi_rvalid      (i_axi_rvalid),
    .o_axi_rready      (axi_rready),
    .i_issue_valid     (dma_issue_valid),
    .i_issue           (dma_issue),
    .o_issue_ready     (dma_issue_ready),
    .i_fetch_req       (fetch_req),
    .o_fetch_req_ready (fetch_req_ready),
    .o_fetch_rsp       (fetch_rsp),
    .o_gb_wr_req       (gb_wr_req[GB_WR_DMA]),
    .i_gb_wr_ready     (gb_wr_ready[GB_WR_DMA]),
    .i_gb_wr_done      (gb_wr_done[GB_WR_DMA]),
    .o_gb_rd_req       (gb_rd_req[GB_RD_DMA]),
    .i_gb_rd_ready     (gb_rd_ready[GB_RD_DMA]),
    .i_gb_rd_rsp       (gb_rd_rsp[GB_RD_DMA]),
    .o_release         (dma_release),
    .o_complete        (dma_complete),
    .o_err             (dma_err),
    .i_abort           (abort),
    .i_abort_done      (abort_done),
    .i_stop_req        (i_stop_req),
    .o_idle            (o_idle_ack),
    .o_busy            (dma_busy),
    .o_stall           (dma_stall)
  );

  // ==========================================================================
  // Global buffer
  // ==========================================================================
  cpr_gbuf u_gbuf (
    .i_clk      (i_clk),
    .i_rst_n    (unit_rst_n_r),
    .i_rd_req   (gb_rd_req),
    .o_rd_ready (gb_rd_ready),
    .o_rd_rsp   (gb_rd_rsp),
    .i_wr_req   (gb_wr_req),
    .o_wr_ready (gb_wr_ready),
    .o_wr_done  (gb_wr_done)
  );

  // ==========================================================================
  // Table engine
  // ==========================================================================
  // Port c serves core c. Table loads come from core 0 only.
  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] lut_req_valid;
  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] lut_req_ready;
  func_e [LUT_PORTS-1:0]                 lut_req_func;
  fi32_t [LUT_PORTS-1:0][LUT_LANES-1:0]  lut_req_value;
  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] lut_rsp_valid;
  fi32_t [LUT_LANES-1:0]                 lut_rsp_value;
  logic  [NUM_CORES-1:0]                 lut_want;
  logic  [NUM_CORES-1:0]                 lut_full;
  logic  [NUM_CORES-1:0]                 lut_post;
  logic  [NUM_CORES-1:0]                 lut_alone;
  logic  [NUM_CORES-1:0]                 lut_block;
  // The load outputs of the other cores stay idle
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [NUM_CORES-1:0]                 load_valid;
  logic  [NUM_CORES-1:0]                 load_first;
  func_e [NUM_CORES-1:0]                 load_func;
  word_t [NUM_CORES-1:0]                 load_data;
  /* verilator lint_on UNUSEDSIGNAL */

  cpr_lut u_lut (
    .i_clk       (i_clk),
    .i_rst_n     (unit_rst_n_r),
    .i_load_valid(load_valid[0]),
    .i_load_first(load_first[0]),
    .i_load_func (load_func[0]),
    .i_load_data (load_data[0]),
    .i_req_valid (lut_req_valid),
    .o_req_ready (lut_req_ready),
    .i_req_func  (lut_req_func),
    .i_req_value (lut_req_value),
    .o_rsp_valid (lut_rsp_valid),
    .o_rsp_value (lut_rsp_value)
  );

  cpr_ppa_share u_lut_share (
    .i_clk  (i_clk),
    .i_rst_n(unit_rst_n_r),
    .i_want (lut_want),
    .i_full (lut_full),
    .i_post (lut_post),
    .o_alone(lut_alone),
    .o_block(lut_block)
  );

  // ==========================================================================
  // Reduction unit
  // ==========================================================================
  // One unit for all cores. It reads and writes on the PPA ports of the core
  // whose REDUCE it runs, through that core's port multiplexer.
  logic        [NUM_CORES-1:0] red_cmd_valid;
  core_issue_t [NUM_CORES-1:0] red_cmd;
  logic        [NUM_CORES-1:0] red_cmd_ready;
  gb_rd_req_t                  red_rd_req;
  logic        [NUM_CORES-1:0] red_rd_ready;
  gb_rd_rsp_t  [NUM_CORES-1:0] red_rd_rsp;
  gb_wr_req_t                  red_wr_req;
  logic        [NUM_CORES-1:0] red_wr_ready;
  logic        [NUM_CORES-1:0] red_wr_done;
  tag_event_t  [NUM_CORES-1:0] red_release;
  tag_event_t  [NUM_CORES-1:0] red_complete;

  cpr_red u_red (
    .i_clk      (i_clk),
    .i_rst_n    (unit_rst_n_r),
    .i_cmd_valid(red_cmd_valid),
    .i_cmd      (red_cmd),
    .o_cmd_ready(red_cmd_ready),
    .i_abort    (abort),
    .o_rd_req   (red_rd_req),
    .i_rd_ready (red_rd_ready),
    .i_rd_rsp   (red_rd_rsp),
    .o_wr_req   (red_wr_req),
    .i_wr_ready (red_wr_ready),
    .i_wr_done  (red_wr_done),
    .o_release  (red_release),
    .o_complete (red_complete),
    .o_busy     (red_busy),
    .o_stall    (red_stall)
  );

  // ==========================================================================
  // Matrix cores
  // ==========================================================================
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    localparam int unsigned RD     = GB_RD_CORE0 + GB_RD_PER_CORE * c;
    localparam int unsigned PPA_RD = RD + GB_RD_PPA_OFS;
    localparam int unsigned WR     = GB_WR_CORE0 + c;

    assign red_cmd[c]      = core_issue[c];
    assign red_rd_ready[c] = gb_rd_ready[PPA_RD];
    assign red_rd_rsp[c]   = gb_rd_rsp[PPA_RD];
    assign red_wr_ready[c] = gb_wr_ready[WR];
    assign red_wr_done[c]  = gb_wr_done[WR];

    cpr_core u_core (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n_r),
      .i_issue_valid  (core_issue_valid[c]),
      .i_issue        (core_issue[c]),
      .o_issue_ready  (core_issue_ready[c]),
      .o_opa_rd_req   (gb_rd_req[RD+:GB_RD_OPA_PORTS]),
      .i_opa_rd_ready (gb_rd_ready[RD+:GB_RD_OPA_PORTS]),
      .i_opa_rd_rsp   (gb_rd_rsp[RD+:GB_RD_OPA_PORTS]),
      .o_ppa_rd_req   (gb_rd_req[PPA_RD]),
      .i_ppa_rd_ready (gb_rd_ready[PPA_RD]),
      .i_ppa_rd_rsp   (gb_rd_rsp[PPA_RD]),
      .o_ppa_wr_req   (gb_wr_req[WR]),
      .i_ppa_wr_ready (gb_wr_ready[WR]),
      .i_ppa_wr_done  (gb_wr_done[WR]),
      .o_lut_req_valid(lut_req_valid[c]),
      .i_lut_req_ready(lut_req_ready[c]),
      .o_lut_req_func (lut_req_func[c]),
      .o_lut_req_value(lut_req_value[c]),
      .i_lut_rsp_valid(lut_rsp_valid[c]),
      .i_lut_rsp_value(lut_rsp_value),
      .i_lut_alone    (lut_alone[c]),
      .i_lut_block    (lut_block[c]),
      .o_lut_want     (lut_want[c]),
      .o_lut_full     (lut_full[c]),
      .o_lut_post     (lut_post[c]),
      .o_load_valid   (load_valid[c]),
      .o_load_first   (load_first[c]),
      .o_load_func    (load_func[c]),
      .o_load_data    (load_data[c]),
      .o_red_cmd_valid(red_cmd_valid[c]),
      .i_red_cmd_ready(red_cmd_ready[c]),
      .i_red_busy     (red_busy[c]),
      .i_red_rd_req   (red_rd_req),
      .i_red_wr_req   (red_wr_req),
      .i_red_release  (red_release[c]),
      .i_red_complete (red_complete[c]),
      .o_release      (core_release[c]),
      .o_complete     (core_complete[c]),
      .i_abort        (abort),
      .o_busy         (core_busy[c]),
      .o_stall        (core_stall[c]),
      .o_ppa_busy     (ppa_busy[c]),
      .o_ppa_stall    (ppa_stall[c]),
      .o_lut_busy     (lut_busy[c]),
      .o_lut_stall    (lut_stall[c])
    );

    assign engine_busy[5+2*c]  = core_busy[c];
    assign engine_stall[5+2*c] = core_stall[c];
    assign engine_busy[6+2*c]  = ppa_busy[c];
    assign engine_stall[6+2*c] = ppa_stall[c];
  end

  // ==========================================================================
  // Tensor unit
  // ==========================================================================
  cpr_tmu u_tmu (
    .i_clk         (i_clk),
    .i_rst_n       (unit_rst_n_r),
    .i_issue_valid (tmu_issue_valid),
    .i_issue       (tmu_issue),
    .o_issue_ready (tmu_issue_ready),
    .o_gb_rd_req   (gb_rd_req[GB_RD_TMU]),
    .i_gb_rd_ready (gb_rd_ready[GB_RD_TMU]),
    .i_gb_rd_rsp   (gb_rd_rsp[GB_RD_TMU]),
    .o_gb_wr_req   (gb_wr_req[GB_WR_TMU]),
    .i_gb_wr_ready (gb_wr_ready[GB_WR_TMU]),
    .i_gb_wr_done  (gb_wr_done[GB_WR_TMU]),
    .o_release     (tmu_release),
    .o_complete    (tmu_complete),
    .i_abort       (abort),
    .o_busy        (tmu_busy),
    .o_stall       (tmu_stall)
  );

  // ==========================================================================
  // Activity counters
  // ==========================================================================
  assign engine_busy[0]  = cmd_busy;
  assign engine_stall[0] = cmd_stall;
  assign engine_busy[1]  = dma_busy;
  assign engine_stall[1] = dma_stall;
  assign engine_busy[2]  = tmu_busy;
  assign engine_stall[2] = tmu_stall;

  // The table engine is busy or stalled for either core
  assign engine_busy[3]  = |lut_busy;
  assign engine_stall[3] = |lut_stall;

  // Reduction unit
  assign engine_busy[4]  = |red_busy;
  assign engine_stall[4] = red_stall;

endmodule
