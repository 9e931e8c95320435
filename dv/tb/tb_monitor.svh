// ============================================================================
// tb_monitor.svh  Port monitors, traffic counters and reset checks
// ============================================================================

  // ==========================================================================
  // Traffic counters
  // ==========================================================================
  // Everything here is taken from the ports, sampled at the rising edge.
  longint unsigned ar_bursts = 0;
  longint unsigned ar_beats  = 0;
  longint unsigned r_beats   = 0;
  longint unsigned r_last    = 0;
  longint unsigned aw_bursts = 0;
  longint unsigned w_beats   = 0;
  longint unsigned b_count   = 0;
  int              rd_open   = 0;
  int              wr_open   = 0;
  int              wdata_open = 0;

  // Counts at the start of a run; the first R beat after it is recorded
  typedef struct packed {
    longint unsigned ar_bursts;
    longint unsigned ar_beats;
    longint unsigned r_beats;
    longint unsigned aw_bursts;
    longint unsigned w_beats;
    longint unsigned b_count;
  } traffic_t;

  traffic_t        mark;
  longint unsigned r_first_mark = 0;

  function automatic void mark_traffic();
    mark.ar_bursts = ar_bursts;
    mark.ar_beats  = ar_beats;
    mark.r_beats   = r_beats;
    mark.aw_bursts = aw_bursts;
    mark.w_beats   = w_beats;
    mark.b_count   = b_count;
  endfunction

  // Outstanding bursts seen at the ports, cleared with the memory's reset
  always @(posedge i_clk) begin
    if (!mem_rst_n) begin
      rd_open    <= 0;
      wr_open    <= 0;
      wdata_open <= 0;
    end else begin
      rd_open <= rd_open + ((o_axi_arvalid && i_axi_arready) ? 1 : 0)
                 - ((i_axi_rvalid && o_axi_rready && i_axi_rlast) ? 1 : 0);
      wr_open <= wr_open + ((o_axi_awvalid && i_axi_awready) ? 1 : 0)
                 - ((i_axi_bvalid && o_axi_bready) ? 1 : 0);
      wdata_open <= wdata_open + ((o_axi_awvalid && i_axi_awready) ? 1 : 0)
                    - ((o_axi_wvalid && i_axi_wready && o_axi_wlast) ? 1 : 0);
    end
    if (o_axi_arvalid && i_axi_arready) begin
      ar_bursts <= ar_bursts + 1;
      ar_beats  <= ar_beats + longint'(o_axi_arlen) + 1;
    end
    if (i_axi_rvalid && o_axi_rready) begin
      r_beats <= r_beats + 1;
      if (r_beats == mark.r_beats) r_first_mark <= cycle;
      r_last <= cycle;
    end
    if (o_axi_awvalid && i_axi_awready) aw_bursts <= aw_bursts + 1;
    if (o_axi_wvalid && i_axi_wready) w_beats <= w_beats + 1;
    if (i_axi_bvalid && o_axi_bready) b_count <= b_count + 1;
  end

  // Interleaved read data at the ports: an R beat taken while a burst of
  // another ID has taken beats and has more to come
  int unsigned     r_taken [AXI_NUM_IDS];
  longint unsigned r_mixed_beats = 0;
  longint unsigned r_mixed_errors = 0;

  always @(posedge i_clk) begin
    bit other;
    if (!mem_rst_n) begin
      for (int i = 0; i < AXI_NUM_IDS; i++) r_taken[i] = 0;
    end else if (i_axi_rvalid && o_axi_rready) begin
      other = 1'b0;
      for (int i = 0; i < AXI_NUM_IDS; i++) begin
        if (i != int'(i_axi_rid) && r_taken[i] != 0) other = 1'b1;
      end
      if (other) r_mixed_beats++;
      if (other && i_axi_rresp[1]) r_mixed_errors++;
      if (i_axi_rlast) r_taken[i_axi_rid] = 0;
      else r_taken[i_axi_rid]++;
    end
  end

  // ==========================================================================
  // Quiesce checks
  // ==========================================================================
  // While the stop request has been seen, no new AR or AW may be offered. A
  // request already waiting for ready when the stop came must stay, so only
  // a rising valid counts. The NPU registers the stop request, so a request
  // raised at the first edge that samples it high is still allowed.
  logic stop_q    = 1'b0;
  logic stop_q2   = 1'b0;
  logic arvalid_q = 1'b0;
  logic arready_q = 1'b0;
  logic awvalid_q = 1'b0;
  logic awready_q = 1'b0;
  logic rst_q     = 1'b1;

  always @(posedge i_clk) begin
    if (i_rst_n && rst_q && stop_q2 && stop_q && i_stop_req) begin
      if (o_axi_arvalid && !(arvalid_q && !arready_q)) fail("new AR issued while stopped");
      if (o_axi_awvalid && !(awvalid_q && !awready_q)) fail("new AW issued while stopped");
    end
    if (i_rst_n && rst_q && stop_q && i_stop_req) begin
      if (o_idle_ack) begin
        if (rd_open != 0 || wr_open != 0 || wdata_open != 0) begin
          fail($sformatf("idle acknowledge with bursts open: %0d reads, %0d writes, %0d write data",
                         rd_open, wr_open, wdata_open));
        end
        if (o_axi_arvalid || o_axi_awvalid || o_axi_wvalid) fail("idle acknowledge with a valid AXI request");
      end
    end
    stop_q    <= i_stop_req;
    stop_q2   <= stop_q;
    arvalid_q <= o_axi_arvalid;
    arready_q <= i_axi_arready;
    awvalid_q <= o_axi_awvalid;
    awready_q <= i_axi_awready;
    rst_q     <= i_rst_n;
  end

  // ==========================================================================
  // Reset and sync checks
  // ==========================================================================
  // The reset is synchronous, so the outputs are checked from the second
  // cycle that the reset is held low.
  property p_reset_quiet;
    @(posedge i_clk) (!i_rst_n && !rst_q) |->
      !(o_axi_arvalid || o_axi_awvalid || o_axi_wvalid || o_axi_rready || o_axi_bready ||
        o_apb_pready || o_irq || o_sync_out_req || o_sync_in_ack);
  endproperty
  a_reset_quiet: assert property (p_reset_quiet)
    else fail("an AXI valid or ready, PREADY, the interrupt or a sync output is high in reset");

  // The logic leaves reset one cycle after the input, so no inbound signal may
  // be taken in the first cycle with the reset input high
  property p_sync_first_cycle;
    @(posedge i_clk) (i_rst_n && !rst_q) |-> !o_sync_in_ack && !o_sync_out_req;
  endproperty
  a_sync_first_cycle: assert property (p_sync_first_cycle)
    else fail("sync acknowledge or request in the first cycle after reset");

  // The handshake outputs of section 9, one bit each
  localparam int unsigned HS_COUNT = 9;
  localparam string       HS_NAME [HS_COUNT] = '{"ARVALID", "AWVALID", "WVALID", "RREADY", "BREADY",
                                                  "PREADY", "sync_out_req", "sync_in_ack", "irq"};
  logic [HS_COUNT-1:0] hs_out;
  assign hs_out = {o_irq, o_sync_in_ack, o_sync_out_req, o_apb_pready, o_axi_bready, o_axi_rready,
                   o_axi_wvalid, o_axi_awvalid, o_axi_arvalid};

  function automatic string hs_names(input logic [HS_COUNT-1:0] bits);
    string names;
    names = "";
    for (int i = 0; i < HS_COUNT; i++) begin
      if (bits[i] === 1'b1) names = {names, (names.len() != 0) ? " " : "", HS_NAME[i]};
    end
    return names;
  endfunction

  // The outputs stay low in the first cycle with the reset input high, after
  // a reset of any length (section 9), as they are in the reset
  always @(posedge i_clk) begin
    if (i_rst_n === 1'b1 && rst_q === 1'b0 && (|hs_out) === 1'b1) begin
      fail($sformatf("%s high in the first cycle with i_rst_n high", hs_names(hs_out)));
    end
  end

  // A raised AXI valid stays high until its handshake (AXI A3.2.1). Only the
  // reset of the NPU ends it.
  a_ar_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                              o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid)
    else fail("ARVALID fell without its handshake");
  a_aw_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                              o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid)
    else fail("AWVALID fell without its handshake");
  a_w_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                             o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid)
    else fail("WVALID fell without its handshake");

  // Sync transfers seen at the ports
  longint unsigned sync_in_count  = 0;
  longint unsigned sync_out_count = 0;

  // The signal that a peer keeps requesting across a reset of the design
  localparam int unsigned RESET_SIGNAL_ID = 14;
  logic                   sync_req_first  = 1'b0;

  always @(posedge i_clk) begin
    if (i_rst_n && !rst_q) sync_req_first <= i_sync_in_req && i_sync_in_id == SYNC_ID_W'(RESET_SIGNAL_ID);
    if (i_sync_in_req && o_sync_in_ack) sync_in_count <= sync_in_count + 1;
    if (o_sync_out_req && i_sync_out_ack) sync_out_count <= sync_out_count + 1;
  end

  property p_known_outputs;
    @(posedge i_clk) disable iff (!i_rst_n || !rst_q)
      !$isunknown({o_axi_arvalid, o_axi_awvalid, o_axi_wvalid, o_axi_rready, o_axi_bready,
                   o_irq, o_sync_out_req, o_sync_in_ack, o_idle_ack});
  endproperty
  a_known_outputs: assert property (p_known_outputs)
    else fail("a control output is X or Z out of reset");
