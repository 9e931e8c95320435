// ============================================================================
// cpr_core.sv  Matrix core: MPA, ACC and PPA
// ============================================================================
module cpr_core
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_lut_pkg::*;
  import cpr_ppa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Commands
  input  logic        i_issue_valid,
  input  core_issue_t i_issue,
  output logic        o_issue_ready,

  // Operand read ports
  output gb_rd_req_t [GB_RD_OPA_PORTS-1:0] o_opa_rd_req,
  input  logic       [GB_RD_OPA_PORTS-1:0] i_opa_rd_ready,
  input  gb_rd_rsp_t [GB_RD_OPA_PORTS-1:0] i_opa_rd_rsp,

  // PPA ports
  output gb_rd_req_t o_ppa_rd_req,
  input  logic       i_ppa_rd_ready,
  input  gb_rd_rsp_t i_ppa_rd_rsp,
  output gb_wr_req_t o_ppa_wr_req,
  input  logic       i_ppa_wr_ready,
  input  logic       i_ppa_wr_done,

  // Table engine: lookup port, share and table load
  output logic  [LUT_GROUPS-1:0] o_lut_req_valid,
  input  logic  [LUT_GROUPS-1:0] i_lut_req_ready,
  output func_e                  o_lut_req_func,
  output fi32_t [LUT_LANES-1:0]  o_lut_req_value,
  input  logic  [LUT_GROUPS-1:0] i_lut_rsp_valid,
  input  fi32_t [LUT_LANES-1:0]  i_lut_rsp_value,
  input  logic                   i_lut_alone,
  input  logic                   i_lut_block,
  output logic                   o_lut_want,
  output logic                   o_lut_full,
  output logic                   o_lut_post,
  output logic                   o_load_valid,
  output logic                   o_load_first,
  output func_e                  o_load_func,
  output word_t                  o_load_data,

  // Reduction unit
  output logic       o_red_cmd_valid,
  input  logic       i_red_cmd_ready,
  input  logic       i_red_busy,
  input  gb_rd_req_t i_red_rd_req,
  input  gb_wr_req_t i_red_wr_req,
  input  tag_event_t i_red_release,
  input  tag_event_t i_red_complete,

  // Tag events
  output tag_event_t o_release,
  output tag_event_t o_complete,

  input logic i_abort,

  // Activity of the array (MPA and ACC) and of the PPA
  output logic o_busy,
  output logic o_stall,
  output logic o_ppa_busy,
  output logic o_ppa_stall,
  output logic o_lut_busy,
  output logic o_lut_stall
);

  // ==========================================================================
  // Command routing
  // ==========================================================================
  // The PPA takes every TMATMUL and POST in issue order. A TMATMUL also
  // needs the MPA, and POST runs in the PPA alone. A REDUCE waits until
  // the core is idle and then holds it until the REDUCE completes.
  localparam int unsigned OPCODE_W = $bits(opcode_e);

  logic is_tmatmul;
  logic is_reduce;
  logic mpa_ready;
  logic ppa_cmd_ready;
  logic red_ready;
  logic red_busy;
  logic ppa_busy;
  logic mpa_busy;
  logic acc_busy;
  logic core_idle;
  logic take;

  // After an abort the MPA and the preload can still have reads in flight
  // once the PPA is idle, and the preload reads on the PPA's port, so a
  // REDUCE also waits for them.
  assign core_idle     = !ppa_busy && !mpa_busy && !acc_busy;

  assign is_tmatmul    = (i_issue.cmd[OPCODE_W-1:0] == OP_TMATMUL);
  assign is_reduce     = i_issue_valid && (i_issue.cmd[OPCODE_W-1:0] == OP_REDUCE);
  // The opcode is read only with a valid command, so that the ready stays
  // known while the queue is empty
  assign o_issue_ready = !i_abort && !red_busy &&
                         (is_reduce ? (red_ready && core_idle) :
                          (ppa_cmd_ready && (mpa_ready || (i_issue_valid && !is_tmatmul))));
  assign take          = i_issue_valid && o_issue_ready;

  // ==========================================================================
  // Matrix processing array
  // ==========================================================================
  mac_row_t                mac_row;
  logic     [ACC_BUFS-1:0] row_free;
  logic     [ACC_BUFS-1:0] buf_done;
  logic                    mpa_stall;
  acc_load_t               load;
  logic                    load_ready;
  logic                    load_here;
  logic                    load_row;

  cpr_mpa u_mpa (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue_valid(take && is_tmatmul),
    .i_issue      (i_issue),
    .o_issue_ready(mpa_ready),
    .i_abort      (i_abort),
    .o_rd_req     (o_opa_rd_req),
    .i_rd_ready   (i_opa_rd_ready),
    .i_rd_rsp     (i_opa_rd_rsp),
    .o_row        (mac_row),
    .i_row_free   (row_free),
    .i_buf_done   (buf_done),
    .o_load       (load),
    .i_load_ready (load_ready),
    .i_load_here  (load_here),
    .i_load_row   (load_row),
    .o_busy       (mpa_busy),
    .o_stall      (mpa_stall)
  );

  // ==========================================================================
  // Accumulator
  // ==========================================================================
  acc_drain_t drain;
  logic       drain_ready;
  gb_rd_req_t load_rd_req;
  logic       load_rd_ready;
  gb_rd_rsp_t load_rd_rsp;

  cpr_acc u_acc (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_row        (mac_row),
    .o_row_free   (row_free),
    .o_buf_done   (buf_done),
    .o_drain      (drain),
    .i_drain_ready(drain_ready),
    .i_load       (load),
    .o_load_ready (load_ready),
    .o_load_here  (load_here),
    .o_load_row   (load_row),
    .o_rd_req     (load_rd_req),
    .i_rd_ready   (load_rd_ready),
    .i_rd_rsp     (load_rd_rsp),
    .o_busy       (acc_busy)
  );

  // ==========================================================================
  // Post-processing
  // ==========================================================================
  gb_rd_req_t ppa_rd_req;
  logic       ppa_rd_ready;
  gb_rd_rsp_t ppa_rd_rsp;
  gb_rd_req_t port_rd_req;
  logic       port_rd_ready;
  gb_rd_rsp_t port_rd_rsp;
  gb_wr_req_t ppa_wr_req;
  logic       ppa_wr_ready;
  logic       ppa_wr_done;
  tag_event_t ppa_release;
  tag_event_t ppa_complete;

  cpr_ppa u_ppa (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cmd_valid  (take && !is_reduce),
    .i_cmd        ('{tag: i_issue.tag, cmd: i_issue.cmd}),
    .o_cmd_ready  (ppa_cmd_ready),
    .i_abort      (i_abort),
    .i_drain      (drain),
    .o_drain_ready(drain_ready),
    .o_wr_req     (ppa_wr_req),
    .i_wr_ready   (ppa_wr_ready),
    .i_wr_done    (ppa_wr_done),
    .o_rd_req     (ppa_rd_req),
    .i_rd_ready   (ppa_rd_ready),
    .i_rd_rsp     (ppa_rd_rsp),
    .o_lut_req_valid(o_lut_req_valid),
    .i_lut_req_ready(i_lut_req_ready),
    .o_lut_req_func (o_lut_req_func),
    .o_lut_req_value(o_lut_req_value),
    .i_lut_rsp_valid(i_lut_rsp_valid),
    .i_lut_rsp_value(i_lut_rsp_value),
    .i_lut_alone  (i_lut_alone),
    .i_lut_block  (i_lut_block),
    .o_lut_want   (o_lut_want),
    .o_lut_full   (o_lut_full),
    .o_lut_post   (o_lut_post),
    .o_load_valid (o_load_valid),
    .o_load_first (o_load_first),
    .o_load_func  (o_load_func),
    .o_load_data  (o_load_data),
    .o_release    (ppa_release),
    .o_complete   (ppa_complete),
    .o_busy       (ppa_busy),
    .o_lut_busy   (o_lut_busy),
    .o_lut_stall  (o_lut_stall)
  );

  // The preload shares the PPA's read port
  cpr_acc_port u_rd_port (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load_req  (load_rd_req),
    .o_load_ready(load_rd_ready),
    .o_load_rsp  (load_rd_rsp),
    .i_ppa_req   (ppa_rd_req),
    .o_ppa_ready (ppa_rd_ready),
    .o_ppa_rsp   (ppa_rd_rsp),
    .o_rd_req    (port_rd_req),
    .i_rd_ready  (port_rd_ready),
    .i_rd_rsp    (port_rd_rsp)
  );

  // ==========================================================================
  // Reduction unit
  // ==========================================================================
  assign o_red_cmd_valid = take && is_reduce;
  assign red_ready       = i_red_cmd_ready;
  assign red_busy        = i_red_busy;

  // The reduction unit holds the PPA's gbuf ports while it runs a REDUCE of
  // this core. The PPA is idle then, with no read or write of its own in
  // flight.
  always_comb begin
    o_ppa_rd_req       = red_busy ? i_red_rd_req : port_rd_req;
    port_rd_ready      = i_ppa_rd_ready && !red_busy;
    port_rd_rsp        = i_ppa_rd_rsp;
    port_rd_rsp.valid  = i_ppa_rd_rsp.valid && !red_busy;
    o_ppa_wr_req       = red_busy ? i_red_wr_req : ppa_wr_req;
    ppa_wr_ready       = i_ppa_wr_ready && !red_busy;
    ppa_wr_done        = i_ppa_wr_done && !red_busy;
    o_release          = i_red_release.valid ? i_red_release : ppa_release;
    o_complete         = i_red_complete.valid ? i_red_complete : ppa_complete;
  end

  // The array is busy while the MPA runs or an ACC buffer holds a tile. The
  // PPA stalls while one of its gbuf requests waits for its bank; a preload
  // read of the ACC on the shared read port counts only while the PPA is busy.
  assign o_busy      = mpa_busy || acc_busy;
  assign o_stall     = mpa_stall;
  assign o_ppa_busy  = ppa_busy;
  assign o_ppa_stall = ppa_busy && ((port_rd_req.valid && !port_rd_ready) ||
                                    (ppa_wr_req.valid && !ppa_wr_ready));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_red_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    red_busy |-> !ppa_busy && !port_rd_req.valid && !ppa_wr_req.valid);

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_red_release.valid && ppa_release.valid) && !(i_red_complete.valid && ppa_complete.valid));

endmodule
