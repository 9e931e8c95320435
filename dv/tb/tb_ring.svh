// ============================================================================
// tb_ring.svh  Ring disabled with its next job fetched ahead
// ============================================================================

  // ==========================================================================
  // Case lines
  // ==========================================================================
  int              rd_ring = -1;
  logic [15:0]     rd_next = '0;
  logic [15:0]     rd_next_end = '0;
  bit              rd_refetch = 1'b0;
  logic [15:0]     rd_refetch_to = '0;

  // Byte ranges that no burst may touch: read or write, and from the
  // doorbell until the host enables the ring again or until the run ends
  bit              rd_quiet_write [$];
  bit              rd_quiet_run [$];
  logic [39:0]     rd_quiet_lo [$];
  logic [39:0]     rd_quiet_hi [$];
  int unsigned     rd_quiet_hits [$];
  logic [7:0]      rd_quiet_init [logic [39:0]];

  // Returns 1 when the line is one of this file's
  function automatic bit ring_cfg_line(ref string fields[$], input string line);
    if (fields[0] == "ring_disable" && fields.size() == 4) begin
      rd_ring     = int'(to_num(fields[1], line));
      rd_next     = 16'(to_num(fields[2], line));
      rd_next_end = 16'(to_num(fields[3], line));
      if (rd_ring < 0 || rd_ring >= NUM_RINGS) $fatal(1, "tb_top: ring %0d not in this build: %s", rd_ring, line);
      return 1'b1;
    end
    if (fields[0] == "ring_refetch" && fields.size() == 3) begin
      if (int'(to_num(fields[1], line)) != rd_ring) $fatal(1, "tb_top: ring_refetch before or unlike ring_disable: %s", line);
      rd_refetch    = 1'b1;
      rd_refetch_to = 16'(to_num(fields[2], line));
      return 1'b1;
    end
    if (fields[0] == "ring_quiet" && fields.size() == 5) begin
      if (fields[1] != "read" && fields[1] != "write") $fatal(1, "tb_top: bad burst kind in: %s", line);
      if (fields[4] != "disabled" && fields[4] != "run") $fatal(1, "tb_top: bad span in: %s", line);
      rd_quiet_write.push_back(fields[1] == "write");
      rd_quiet_lo.push_back(40'(to_num(fields[2], line)));
      rd_quiet_hi.push_back(40'(to_num(fields[3], line)));
      rd_quiet_run.push_back(fields[4] == "run");
      rd_quiet_hits.push_back(0);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Port observation
  // ==========================================================================
  // rd_armed from the doorbell; rd_window until the host enables the ring
  // again; rd_fetched once the last R beat of B's last slot has been taken
  bit              rd_armed = 1'b0;
  bit              rd_window = 1'b0;
  bit              rd_fetched = 1'b0;
  longint unsigned rd_fetched_cycle = 0;
  logic [39:0]     rd_ar_addr [AXI_NUM_IDS][$];
  logic [2:0]      rd_ar_size [AXI_NUM_IDS][$];
  int unsigned     rd_ar_beat [AXI_NUM_IDS];

  function automatic logic [39:0] rd_slot_addr(input int ring, input logic [15:0] pointer);
    return ring_base[ring] + 40'(64 * (32'(pointer) & ((32'd1 << ring_log2[ring]) - 32'd1)));
  endfunction

  always @(posedge i_clk) begin
    logic [39:0] beat_addr;
    logic [39:0] last_byte;
    int unsigned bytes;
    if (!mem_rst_n) begin
      for (int i = 0; i < AXI_NUM_IDS; i++) begin
        rd_ar_addr[i].delete();
        rd_ar_size[i].delete();
        rd_ar_beat[i] = 0;
      end
    end else if (rd_ring >= 0) begin
      if (o_axi_arvalid && i_axi_arready) begin
        rd_ar_addr[o_axi_arid].push_back(o_axi_araddr);
        rd_ar_size[o_axi_arid].push_back(o_axi_arsize);
      end
      // Each R beat's address from its burst, in order per ID
      if (i_axi_rvalid && o_axi_rready && rd_ar_addr[i_axi_rid].size() != 0) begin
        bytes     = 1 << rd_ar_size[i_axi_rid][0];
        beat_addr = (rd_ar_addr[i_axi_rid][0] & ~40'(bytes - 1)) + 40'(bytes * rd_ar_beat[i_axi_rid]);
        last_byte = rd_slot_addr(rd_ring, rd_next_end - 16'd1) + 40'd63;
        if (rd_armed && !rd_fetched && i_axi_rresp == 2'b00 && beat_addr <= last_byte &&
            last_byte < beat_addr + 40'(bytes)) begin
          rd_fetched       = 1'b1;
          rd_fetched_cycle = cycle;
        end
        if (i_axi_rlast) begin
          void'(rd_ar_addr[i_axi_rid].pop_front());
          void'(rd_ar_size[i_axi_rid].pop_front());
          rd_ar_beat[i_axi_rid] = 0;
        end else begin
          rd_ar_beat[i_axi_rid]++;
        end
      end
      if (rd_armed && i_rst_n) begin
        foreach (rd_quiet_lo[i]) begin
          if (!rd_window && !rd_quiet_run[i]) continue;
          if (!rd_quiet_write[i] && o_axi_arvalid && i_axi_arready &&
              burst_touches(o_axi_araddr, o_axi_arlen, rd_quiet_lo[i], rd_quiet_hi[i])) begin
            rd_quiet_hits[i]++;
          end
          if (rd_quiet_write[i] && o_axi_awvalid && i_axi_awready &&
              burst_touches(o_axi_awaddr, o_axi_awlen, rd_quiet_lo[i], rd_quiet_hi[i])) begin
            rd_quiet_hits[i]++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Jobs ahead of B
  // ==========================================================================
  // Jobs from the ring's start up to B, and the interrupt bits they ask for
  function automatic logic [31:0] rd_irq_before(output int unsigned jobs);
    logic [31:0] bits;
    logic [15:0] pointer;
    logic [15:0] length;
    logic [39:0] slot;
    bits    = '0;
    jobs    = 0;
    pointer = ring_start[rd_ring];
    while (pointer != rd_next && jobs <= 65536) begin
      slot = rd_slot_addr(rd_ring, pointer);
      if ((u_mem.read_byte(slot + 40'd1) & 8'h01) != 8'h00) bits |= 32'(1) << (2 + rd_ring);
      length = {u_mem.read_byte(slot + 40'd5), u_mem.read_byte(slot + 40'd4)};
      if (u_mem.read_byte(slot) != OP_JOB || length == 16'h0) break;
      for (int c = 1; c < int'(length); c++) begin
        slot = rd_slot_addr(rd_ring, pointer + 16'(c));
        if (u_mem.read_byte(slot) == OP_FENCE && (u_mem.read_byte(slot + 40'd1) & 8'h01) != 8'h00) begin
          bits |= 32'h2;
        end
      end
      pointer = pointer + length;
      jobs++;
    end
    return bits;
  endfunction

  // ==========================================================================
  // Host sequence
  // ==========================================================================
  task automatic ring_disable_start();
    if (rd_ring < 0) return;
    rd_fetched = 1'b0;
    rd_window  = 1'b1;
    rd_quiet_init.delete();
    foreach (rd_quiet_hits[i]) begin
      rd_quiet_hits[i] = 0;
      for (logic [39:0] a = rd_quiet_lo[i]; a <= rd_quiet_hi[i]; a++) rd_quiet_init[a] = u_mem.read_byte(a);
    end
    rd_armed = 1'b1;
  endtask

  task automatic rd_check_quiet(input bit run_only, input string when);
    int unsigned changed;
    foreach (rd_quiet_lo[i]) begin
      if (run_only && !rd_quiet_run[i]) continue;
      if (rd_quiet_hits[i] != 0) begin
        fail($sformatf("%0d %s bursts touched 0x%010h to 0x%010h %s", rd_quiet_hits[i],
                       rd_quiet_write[i] ? "write" : "read", rd_quiet_lo[i], rd_quiet_hi[i], when));
      end
      if (!rd_quiet_write[i]) continue;
      changed = 0;
      for (logic [39:0] a = rd_quiet_lo[i]; a <= rd_quiet_hi[i]; a++) begin
        if (u_mem.read_byte(a) !== rd_quiet_init[a]) changed++;
      end
      if (changed != 0) begin
        fail($sformatf("%0d bytes of 0x%010h to 0x%010h changed %s", changed, rd_quiet_lo[i],
                       rd_quiet_hi[i], when));
      end
    end
  endtask

  // From the doorbell to the enable that follows the disable
  task automatic ring_disable_flow();
    logic [31:0]     data;
    logic [31:0]     irq_before;
    int unsigned     jobs_before;
    longint unsigned disabled_at;
    longint unsigned counted_at;
    if (rd_ring < 0) return;
    irq_before = rd_irq_before(jobs_before);

    // A job runs and B's slots have returned
    forever begin
      reg_read(REG_STATUS, data);
      poll_status = data;
      if (rd_fetched && data[2]) break;
      reg_read(ring_reg(rd_ring, RING_JOBS), data);
      poll_jobs = data;
      if (data >= jobs_before) begin
        fail($sformatf("%0d jobs ended before the job at slot %0d had been fetched while one ran",
                       data, rd_next));
        break;
      end
    end
    reg_write(ring_reg(rd_ring, RING_ENABLE), 32'h0);
    disabled_at = cycle;
    $display("NOTE ring %0d disabled %0d cycles after the doorbell, %0d after the slots %0d to %0d returned",
             rd_ring, disabled_at - doorbell_cycle, disabled_at - rd_fetched_cycle, rd_next,
             rd_next_end - 16'd1);

    // The running job ends, then the host waits
    do begin
      reg_read(ring_reg(rd_ring, RING_JOBS), data);
      poll_jobs = data;
    end while (data < jobs_before);
    counted_at = cycle;
    $display("NOTE %0d jobs counted %0d cycles after the disable", data, counted_at - disabled_at);
    repeat (300) @(posedge i_clk);

    // Everything seen, then the checks one by one
    begin
      logic [31:0] jobs;
      logic [31:0] status;
      logic [31:0] fetch;
      logic [31:0] irq;
      string       hits;
      reg_read(ring_reg(rd_ring, RING_JOBS), jobs);
      reg_read(REG_STATUS, status);
      reg_read(ring_reg(rd_ring, RING_FETCH), fetch);
      reg_read(REG_IRQ_STATUS, irq);
      hits = "";
      foreach (rd_quiet_lo[i]) hits = {hits, $sformatf(" %0d", rd_quiet_hits[i])};
      $display("NOTE 300 cycles later: jobs %0d, STATUS 0x%08h, fetch pointer %0d, IRQ_STATUS 0x%08h, bursts on the quiet ranges%s",
               jobs, status, fetch[15:0], irq, hits);
    end
    reg_expect(ring_reg(rd_ring, RING_JOBS), '1, jobs_before,
               "completed jobs 300 cycles after the running job ended, ring disabled");
    reg_expect(REG_STATUS, 32'h4, 32'h0, "job running 300 cycles after the running job ended, ring disabled");
    reg_expect(ring_reg(rd_ring, RING_FETCH), 32'hFFFF, 32'(rd_next),
               "fetch pointer with the ring disabled (B's first slot, B not started)");
    reg_expect(ring_reg(rd_ring, RING_ENABLE), 32'h1, 32'h0, "ring enable after the host cleared it");
    reg_read(REG_IRQ_STATUS, data);
    if (data != irq_before) begin
      fail($sformatf("IRQ_STATUS 0x%08h with the ring disabled, expected 0x%08h from the jobs before slot %0d",
                     data, irq_before, rd_next));
    end
    rd_check_quiet(1'b0, "while the ring was disabled");

    if (rd_refetch) reg_write(ring_reg(rd_ring, RING_FETCH), 32'(rd_refetch_to));
    rd_window = 1'b0;
    reg_write(ring_reg(rd_ring, RING_ENABLE), 32'h1);
    $display("NOTE ring %0d enabled again%s", rd_ring,
             rd_refetch ? $sformatf(" from slot %0d", rd_refetch_to) : "");
  endtask

  // At the end of the run
  task automatic ring_disable_end();
    if (rd_ring < 0) return;
    rd_check_quiet(1'b1, "during the run");
    rd_armed = 1'b0;
  endtask
