// ============================================================================
// cpr_acc_port.sv  PPA read port shared with the preload
// ============================================================================
module cpr_acc_port
  import cpr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Preload requests
  input  gb_rd_req_t i_load_req,
  output logic       o_load_ready,
  output gb_rd_rsp_t o_load_rsp,

  // PPA requests
  input  gb_rd_req_t i_ppa_req,
  output logic       o_ppa_ready,
  output gb_rd_rsp_t o_ppa_rsp,

  // gbuf read port
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp
);

  // Reads in flight on the port, whose data returns in request order
  localparam int unsigned OWNER_DEPTH   = 8;
  localparam int unsigned OWNER_COUNT_W = $clog2(OWNER_DEPTH + 1);

  // ==========================================================================
  // Request select
  // ==========================================================================
  // The PPA goes first. A request that the port has not taken keeps the
  // port, so that the port sees a stable request.
  logic hold_r;
  logic hold_ppa_r;
  logic pick_ppa;
  logic room;
  logic accept;

  assign pick_ppa = hold_r ? hold_ppa_r : i_ppa_req.valid;

  always_comb begin
    o_rd_req       = pick_ppa ? i_ppa_req : i_load_req;
    o_rd_req.valid = o_rd_req.valid && room;
  end

  assign accept       = o_rd_req.valid && i_rd_ready;
  assign o_ppa_ready  = accept && pick_ppa;
  assign o_load_ready = accept && !pick_ppa;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= o_rd_req.valid && !i_rd_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_ppa_r <= pick_ppa;
  end

  // ==========================================================================
  // Return routing
  // ==========================================================================
  logic                     owner_ppa;
  logic                     owner_valid;
  logic [OWNER_COUNT_W-1:0] owner_count;

  cpr_fifo #(
    .WIDTH($bits(owner_ppa)),
    .DEPTH(OWNER_DEPTH)
  ) u_owner (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(accept),
    .o_push_ready(room),
    .i_push_data (pick_ppa),
    .o_pop_valid (owner_valid),
    .i_pop_ready (i_rd_rsp.valid),
    .o_pop_data  (owner_ppa),
    .o_count     (owner_count)
  );

  always_comb begin
    o_ppa_rsp        = i_rd_rsp;
    o_load_rsp       = i_rd_rsp;
    o_ppa_rsp.valid  = i_rd_rsp.valid && owner_ppa;
    o_load_rsp.valid = i_rd_rsp.valid && !owner_ppa;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_rsp_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp.valid |-> owner_valid);

  a_owner_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(owner_count) <= OWNER_DEPTH);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && !i_rd_ready |=> o_rd_req.valid && $stable(
    o_rd_req.addr
  ));

endmodule
