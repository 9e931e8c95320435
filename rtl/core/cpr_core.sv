// ============================================================================
// cpr_core.sv  Matrix core: MPA, ACC and PPA
// ============================================================================
module cpr_core
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_ppa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Commands
  input  logic        i_issue_valid,
  input  core_issue_t i_issue,
  output logic        o_issue_ready,

  // Operand read ports
  output gb_rd_req_t [1:0] o_opa_rd_req,
  input  logic       [1:0] i_opa_rd_ready,
  input  gb_rd_rsp_t [1:0] i_opa_rd_rsp,

  // PPA ports
  output gb_rd_req_t o_ppa_rd_req,
  input  logic       i_ppa_rd_ready,
  input  gb_rd_rsp_t i_ppa_rd_rsp,
  output gb_wr_req_t o_ppa_wr_req,
  input  logic       i_ppa_wr_ready,
  input  logic       i_ppa_wr_done,

  // Tag events
  output tag_event_t o_release,
  output tag_event_t o_complete,

  input logic i_abort,

  // Activity of the array (MPA and ACC) and of the PPA
  output logic o_busy,
  output logic o_stall,
  output logic o_ppa_busy,
  output logic o_ppa_stall
);

  // ==========================================================================
  // Command routing
  // ==========================================================================
  // The PPA takes every command in issue order. A TMATMUL also needs the
  // MPA, and POST runs in the PPA alone.
  logic is_tmatmul;
  logic mpa_ready;
  logic ppa_cmd_ready;
  logic take;

  assign is_tmatmul    = (i_issue.cmd[7:0] == OP_TMATMUL);
  // The opcode is read only with a valid command, so that the ready stays
  // known while the queue is empty
  assign o_issue_ready = ppa_cmd_ready && !i_abort &&
                         (mpa_ready || (i_issue_valid && !is_tmatmul));
  assign take          = i_issue_valid && o_issue_ready;

  // ==========================================================================
  // Matrix processing array
  // ==========================================================================
  mac_row_t       mac_row;
  logic     [1:0] row_free;
  logic     [1:0] buf_done;
  logic           mpa_busy;
  logic           mpa_stall;
  acc_load_t      load;
  logic           load_ready;
  logic           load_here;
  logic           load_row;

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
  logic       acc_busy;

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
  logic       ppa_busy;
  gb_rd_req_t ppa_rd_req;
  logic       ppa_rd_ready;
  gb_rd_rsp_t ppa_rd_rsp;

  cpr_ppa u_ppa (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cmd_valid  (take),
    .i_cmd        ('{tag: i_issue.tag, cmd: i_issue.cmd}),
    .o_cmd_ready  (ppa_cmd_ready),
    .i_abort      (i_abort),
    .i_drain      (drain),
    .o_drain_ready(drain_ready),
    .o_wr_req     (o_ppa_wr_req),
    .i_wr_ready   (i_ppa_wr_ready),
    .i_wr_done    (i_ppa_wr_done),
    .o_rd_req     (ppa_rd_req),
    .i_rd_ready   (ppa_rd_ready),
    .i_rd_rsp     (ppa_rd_rsp),
    .o_release    (o_release),
    .o_complete   (o_complete),
    .o_busy       (ppa_busy)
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
    .o_rd_req    (o_ppa_rd_req),
    .i_rd_ready  (i_ppa_rd_ready),
    .i_rd_rsp    (i_ppa_rd_rsp)
  );

  // The array is busy while the MPA runs or an ACC buffer holds a tile. The
  // PPA stalls while one of its gbuf requests waits for its bank; a preload
  // read of the ACC on the shared read port counts only while the PPA is busy.
  assign o_busy      = mpa_busy || acc_busy;
  assign o_stall     = mpa_stall;
  assign o_ppa_busy  = ppa_busy;
  assign o_ppa_stall = ppa_busy && ((o_ppa_rd_req.valid && !i_ppa_rd_ready) ||
                                    (o_ppa_wr_req.valid && !i_ppa_wr_ready));

endmodule
