// ============================================================================
// tb_reset.svh  One-cycle resets in mid-traffic
// ============================================================================

  localparam int unsigned SHORT_KINDS = 5;
  localparam string       SHORT_KIND_NAME [SHORT_KINDS] = '{"AR waiting", "W waiting", "AW waiting",
                                                            "bursts open, no request", "sync waiting"};

  bit              short_sampled = 1'b0;

  int unsigned short_before [HS_COUNT];
  int unsigned short_low    [HS_COUNT];
  int unsigned short_after  [HS_COUNT];

  // The cycle (entered 2 time units after its rising edge) matches the kind
  function automatic bit short_point(input int unsigned kind);
    case (kind)
      0: return o_axi_arvalid === 1'b1 && i_axi_arready === 1'b0;
      1: return o_axi_wvalid === 1'b1 && i_axi_wready === 1'b0;
      2: return o_axi_awvalid === 1'b1 && i_axi_awready === 1'b0;
      3: return (rd_open > 0 || wr_open > 0) && o_axi_arvalid === 1'b0 && o_axi_awvalid === 1'b0 &&
                o_axi_wvalid === 1'b0;
      default: return o_sync_out_req === 1'b1 && i_sync_out_ack === 1'b0;
    endcase
  endfunction

  // Cycles after the doorbell at which each kind of point was seen in the
  // checked run before the short resets
  longint unsigned short_seen [SHORT_KINDS][$];
  bit              short_recording = 1'b0;

  task automatic short_record();
    short_recording = 1'b1;
    for (int k = 0; k < SHORT_KINDS; k++) short_seen[k].delete();
    while (short_recording) begin
      @(posedge i_clk);
      #2;
      if (doorbell_cycle == 0 || flow_done) continue;
      for (int k = 0; k < SHORT_KINDS; k++) begin
        if (short_point(k) && short_seen[k].size() < 100000) short_seen[k].push_back(cycle - doorbell_cycle);
      end
    end
  endtask

  // Starts the case from a reset design and returns 2 time units after the
  // rising edge that opens the chosen cycle, with the flow still running.
  // found is clear if the run ended first.
  task automatic short_run_to_point(input int unsigned trial, input longint unsigned calibrated,
                                    output int unsigned kind, output bit found);
    longint unsigned target;
    longint unsigned waited;
    int unsigned     pending;
    doorbell_cycle = 0;
    load_memory();
    start_watchdog(0);
    flow_done = 1'b0;
    fork
      run_flow();
    join_none
    found = 1'b0;
    if (sync_case) begin
      // A signal of the job in the first, second or third cycle that it
      // waits for its acknowledge, or earlier with AXI traffic open. The
      // first signal that waits long enough is taken, so that the runs stop
      // early in the job and stay short.
      kind    = 4;
      wait (doorbell_cycle != 0 || flow_done);
      pending = 0;
      waited  = 0;
      while (!flow_done && waited < 4 * calibrated) begin
        @(posedge i_clk);
        #2;
        waited++;
        if (!short_point(4)) begin
          pending = 0;
          continue;
        end
        pending++;
        if (pending >= 1 + trial % 3 || o_axi_arvalid || o_axi_awvalid || o_axi_wvalid || rd_open > 0 ||
            wr_open > 0) begin
          found = 1'b1;
          break;
        end
      end
    end else begin
      // The kind of the trial, or one that the checked run met
      kind = trial % 4;
      if (short_seen[kind].size() == 0) begin
        int unsigned present[$];
        for (int k = 0; k < 4; k++) if (short_seen[k].size() != 0) present.push_back(k);
        $display("NOTE reset %0d: the checked run met no cycle with %s", trial, SHORT_KIND_NAME[kind]);
        if (present.size() != 0) kind = present[trial % present.size()];
      end
      // The reset falls at the first cycle of the kind after skipping a random
      // share of those that the checked run met
      target = 0;
      if (short_seen[kind].size() > 1) target = $urandom_range((short_seen[kind].size() - 1) * 3 / 4, 0);
      wait (doorbell_cycle != 0 || flow_done);
      waited = 0;
      pending = 0;
      while (!flow_done && waited < 4 * calibrated) begin
        @(posedge i_clk);
        #2;
        waited++;
        if (short_point(kind)) begin
          if (pending >= target) begin
            found = 1'b1;
            break;
          end
          pending++;
        end
      end
    end
    if (!found && !flow_done) begin
      fail($sformatf("reset %0d: no cycle with %s found in %0d cycles", trial, SHORT_KIND_NAME[kind],
                     waited));
      found = 1'b1;
    end
  endtask

  // First cycle out of the short reset: an ID read or a doorbell starts in
  // it, and every register read back is at its reset value
  task automatic short_first_cycle(input int unsigned trial);
    logic [31:0] data;
    logic        err;
    int          ring;
    ring = 0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) if (ring_used[r]) ring = r;
    if (trial % 2 == 0) begin
      reg_write(ring_reg(ring, RING_TAIL), 32'(ring_tail[ring]));
      reg_expect(REG_ID, '1, ID_VALUE, "ID after a doorbell in the first cycle");
    end else begin
      u_apb.apb_read(REG_ID, data, err);
      if (err !== 1'b0 || data !== ID_VALUE) begin
        fail($sformatf("reset %0d: ID read in the first cycle: 0x%08h, PSLVERR %b", trial, data, err));
      end
      reg_write(ring_reg(ring, RING_TAIL), 32'(ring_tail[ring]));
    end
    reg_expect(ring_reg(ring, RING_TAIL), 32'hFFFF, 32'(ring_tail[ring]), "doorbell after a short reset");
    reg_expect(REG_IRQ_ENABLE, '1, 32'h0, "IRQ_ENABLE after a short reset");
    reg_expect(REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after a short reset");
    reg_expect(REG_ERR_STATUS, '1, 32'h0, "ERR_STATUS after a short reset");
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (!ring_used[r]) continue;
      reg_expect(ring_reg(r, RING_ENABLE), '1, 32'h0, "RING_ENABLE after a short reset");
      reg_expect(ring_reg(r, RING_FETCH), '1, 32'h0, "RING_FETCH after a short reset");
      reg_expect(ring_reg(r, RING_JOBS), '1, 32'h0, "RING_JOBS after a short reset");
    end
    if (sync_case) begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        reg_expect(REG_SYNC_COUNT + 12'(4 * i), '1, 32'h0, "SYNC_COUNT after a short reset");
      end
    end
  endtask

  // Samples of the handshake outputs in the first cycle after edge k
  logic [HS_COUNT-1:0] short_mid;
  logic [HS_COUNT-1:0] short_end;

  task automatic short_sample_first_cycle();
    #3;
    short_mid = hs_out;
    #6;
    short_end = hs_out;
    short_sampled = 1'b1;
  endtask

  task automatic run_reset_short(input longint unsigned calibrated, output longint unsigned cycles);
    int unsigned         trials;
    int unsigned         kind;
    bit                  found;
    int unsigned         kinds [SHORT_KINDS];
    logic [HS_COUNT-1:0] seen_before;
    logic [HS_COUNT-1:0] seen_low_mid;
    logic [HS_COUNT-1:0] seen_low_end;
    string               line;

    trials = sync_case ? 3 : 6;
    void'($value$plusargs("short_resets=%d", trials));
    for (int i = 0; i < HS_COUNT; i++) begin
      short_before[i] = 0;
      short_low[i]    = 0;
      short_after[i]  = 0;
    end
    foreach (kinds[i]) kinds[i] = 0;

    apply_reset(1'b1, 1'b1, RESET_CYCLES);
    for (int unsigned t = 0; t < trials; t++) begin
      // A run that ends before the point is run again from a reset
      found = 1'b0;
      for (int attempt = 0; attempt < 4 && !found; attempt++) begin
        if (attempt != 0) begin
          $display("NOTE reset %0d: the run ended before a cycle with %s, run again", t,
                   SHORT_KIND_NAME[kind]);
          apply_reset(1'b1, 1'b1, RESET_CYCLES);
        end
        short_run_to_point(t, calibrated, kind, found);
      end
      if (!found) fail($sformatf("reset %0d: four runs ended before a cycle with %s", t, SHORT_KIND_NAME[kind]));
      kinds[kind]++;

      // The cycle before edge k: the outputs as the run left them, then the
      // reset input low for this cycle only
      seen_before = hs_out;
      disable fork;
      watchdog_on = 1'b0;
      if (sync_case) begin
        u_peer.paused = 1'b1;
        peer_rst_n    = 1'b0;
      end
      i_rst_n   = 1'b0;
      mem_rst_n = 1'b0;
      u_apb.idle();
      #1;
      seen_low_mid = hs_out;
      #5;
      seen_low_end = hs_out;
      @(posedge i_clk);
      i_rst_n    <= 1'b1;
      mem_rst_n  <= 1'b1;
      peer_rst_n <= 1'b1;

      // The first cycle with i_rst_n high: sampled beside an access that
      // starts in it
      short_sampled = 1'b0;
      fork
        short_sample_first_cycle();
      join_none
      short_first_cycle(t);
      wait (short_sampled);

      for (int i = 0; i < HS_COUNT; i++) begin
        short_before[i] += (seen_before[i] === 1'b1) ? 1 : 0;
        short_low[i]    += (seen_low_mid[i] === 1'b1 || seen_low_end[i] === 1'b1) ? 1 : 0;
        short_after[i]  += (short_mid[i] === 1'b1 || short_end[i] === 1'b1) ? 1 : 0;
      end
      $display("NOTE reset %0d at cycle %0d, %0d cycles after the doorbell, at %s: high before it: %s; in the reset cycle: %s; in the first cycle after it: %s",
               t, cycle, cycle - doorbell_cycle, SHORT_KIND_NAME[kind], hs_names(seen_before),
               hs_names(seen_low_mid | seen_low_end), hs_names(short_mid | short_end));
      if ((|(seen_low_mid | seen_low_end)) === 1'b1) begin
        fail($sformatf("reset %0d: %s high in the cycle with i_rst_n low", t,
                       hs_names(seen_low_mid | seen_low_end)));
      end
      if ((|short_mid) === 1'b1) begin
        fail($sformatf("reset %0d: %s high in the first cycle with i_rst_n high after a one-cycle reset",
                       t, hs_names(short_mid)));
      end
      if ((|short_end) === 1'b1) begin
        fail($sformatf("reset %0d: %s high just before the edge after a one-cycle reset", t,
                       hs_names(short_end)));
      end
    end

    // The runs must have met the outputs high, or they show nothing
    line = "";
    for (int i = 0; i < HS_COUNT; i++) begin
      line = {line, $sformatf(" %s %0d/%0d/%0d", HS_NAME[i], short_before[i], short_low[i], short_after[i])};
    end
    $display("NOTE reset_short: %0d one-cycle resets; outputs high before/in/after the reset:%s", trials, line);
    for (int i = 0; i < SHORT_KINDS; i++) begin
      if (kinds[i] != 0) $display("NOTE reset_short: %0d resets at %s", kinds[i], SHORT_KIND_NAME[i]);
    end
    if (sync_case) begin
      if (short_before[6] == 0) fail("no short reset met sync_out_req high");
    end else begin
      for (int i = 0; i < 5; i++) begin
        if (short_before[i] == 0) fail($sformatf("no short reset met %s high", HS_NAME[i]));
      end
    end

    // A run from the reset state to its end
    run_checked(cycles);
  endtask
