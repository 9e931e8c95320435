// ============================================================================
// tb_regs.svh  Directed register test through the top level
// ============================================================================

  localparam logic [39:0] REGS_RING0_BASE = 40'h00_0001_0000;
  localparam logic [39:0] REGS_RING1_BASE = 40'h00_0002_0000;

  task automatic reg_expect_err(input bit write, input logic [11:0] addr, input logic [31:0] data,
                                input string what);
    logic        err;
    logic [31:0] unused;
    if (write) u_apb.apb_write(addr, data, err);
    else u_apb.apb_read(addr, unused, err);
    if (err !== 1'b1) begin
      fail($sformatf("%s: %s of 0x%03h ended without PSLVERR", what, write ? "write" : "read", addr));
    end
  endtask

  // One 64-byte command with its first two dwords, the rest zero
  function automatic void put_command(input logic [39:0] addr, input logic [31:0] dw0,
                                      input logic [31:0] dw1);
    for (int b = 0; b < 64; b++) u_mem.write_byte(addr + 40'(b), 8'h00);
    for (int b = 0; b < 4; b++) begin
      u_mem.write_byte(addr + 40'(b), dw0[8*b+:8]);
      u_mem.write_byte(addr + 40'(4 + b), dw1[8*b+:8]);
    end
  endfunction

  task automatic poll_until(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    for (int i = 0; i < 1000; i++) begin
      reg_read(addr, data);
      if ((data & mask) == value) return;
    end
    fail($sformatf("%s: register 0x%03h still 0x%08h", what, addr, data));
  endtask

  task automatic expect_irq_pin(input logic value, input string what);
    @(posedge i_clk);
    @(posedge i_clk);
    if (o_irq !== value) fail($sformatf("%s: o_irq is %b, expected %b", what, o_irq, value));
  endtask

  // ==========================================================================
  // Partial strobes (section 8): a write is a full write of its strobed bytes
  // ==========================================================================
  // The expected value is the byte merge of the value read back before the
  // write and PWDATA under PSTRB, taken under the register's field mask.
  function automatic logic [31:0] strb_merge(input logic [31:0] old, input logic [31:0] data,
                                             input logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  // Data of the strobe writes from a fixed seed, the same in both simulators
  logic [31:0] strb_lfsr = 32'h1bad_5eed;

  function automatic logic [31:0] strb_random();
    strb_lfsr ^= strb_lfsr << 13;
    strb_lfsr ^= strb_lfsr >> 17;
    strb_lfsr ^= strb_lfsr << 5;
    return strb_lfsr;
  endfunction

  int unsigned strb_writes = 0;
  int unsigned strb_changed = 0;

  // One write with the given strobes, checked against the merge
  task automatic reg_strb_check(input logic [11:0] addr, input logic [31:0] mask,
                                input logic [31:0] wdata, input logic [3:0] strb,
                                input string what);
    logic [31:0] prior;
    logic [31:0] later;
    logic [31:0] expected;
    logic        err;
    reg_read(addr, prior);
    u_apb.apb_write_strb(addr, wdata, strb, err);
    if (err !== 1'b0) begin
      fail($sformatf("%s: PSLVERR on a write of 0x%08h with PSTRB %4b to 0x%03h", what, wdata,
                     strb, addr));
    end
    expected = strb_merge(prior, wdata, strb) & mask;
    reg_read(addr, later);
    strb_writes++;
    if ((expected ^ prior) & mask) strb_changed++;
    if ((later & mask) !== expected) begin
      fail($sformatf("%s: 0x%03h read 0x%08h, then a write of 0x%08h with PSTRB %4b, reads 0x%08h, expected 0x%08h under mask 0x%08h",
                     what, addr, prior & mask, wdata, strb, later & mask, expected, mask));
    end
  endtask

  // A register written to a start value, then once with each strobe value
  // and a few more random ones. The values written are random under
  // data_mask. A write must not make the value one that the register
  // refuses, so with nonzero set no value written has the field zero.
  task automatic strb_sweep(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] data_mask, input bit nonzero, input string what);
    logic [31:0] start;
    logic [31:0] wdata;
    logic [3:0]  strb;
    for (int n = 0; n < 24; n++) begin
      start = strb_random() & data_mask;
      if (nonzero && (start & mask) == 0) start |= 32'h1;
      reg_write(addr, start);
      strb  = (n < 16) ? 4'(n) : 4'(strb_random());
      wdata = strb_random() & data_mask;
      if (nonzero && (wdata & mask) == 0) wdata |= 32'h1;
      reg_strb_check(addr, mask, wdata, strb, what);
    end
  endtask

  task automatic run_regs_strobes();
    logic [31:0] irq_all;
    logic [31:0] fault_strb[4];
    irq_all = 32'h3;
    for (int r = 0; r < NUM_RINGS; r++) irq_all |= 32'(1) << (2 + r);
    strb_writes  = 0;
    strb_changed = 0;

    // The fetch pointer of each ring, disabled: the writes seen at the ports
    // first, then every strobe value
    fault_strb = '{4'b1100, 4'b0001, 4'b0010, 4'b0000};
    for (int r = 0; r < NUM_RINGS; r++) begin
      foreach (fault_strb[i]) begin
        reg_write(ring_reg(r, RING_FETCH), 32'h0000_3b33);
        reg_expect(ring_reg(r, RING_FETCH), 32'hFFFF, 32'h3b33, "RING_FETCH before a partial write");
        reg_strb_check(ring_reg(r, RING_FETCH), 32'hFFFF, 32'h691b_df94, fault_strb[i],
                       $sformatf("partial write of RING_%0d_FETCH", r));
      end
      strb_sweep(ring_reg(r, RING_FETCH), 32'hFFFF, '1, 1'b0, $sformatf("partial write of RING_%0d_FETCH", r));
    end

    // The other read-write registers, each ring disabled
    strb_sweep(REG_IRQ_ENABLE, irq_all, '1, 1'b0, "partial write of IRQ_ENABLE");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    for (int r = 0; r < NUM_RINGS; r++) begin
      strb_sweep(ring_reg(r, RING_BASE_LO), 32'hFFFF_FFC0, '1, 1'b0, $sformatf("partial write of RING_%0d_BASE_LO", r));
      strb_sweep(ring_reg(r, RING_BASE_HI), 32'hFF, '1, 1'b0, $sformatf("partial write of RING_%0d_BASE_HI", r));
      // SIZE takes 1 to 15 and refuses 0, so every value written is in range
      strb_sweep(ring_reg(r, RING_SIZE), 32'hF, 32'hF, 1'b1, $sformatf("partial write of RING_%0d_SIZE", r));
      strb_sweep(ring_reg(r, RING_TAIL), 32'hFFFF, '1, 1'b0, $sformatf("partial write of RING_%0d_TAIL", r));
    end
    for (int i = 0; i < NUM_SYNC_IDS; i += 5) begin
      strb_sweep(REG_SYNC_COUNT + 12'(4 * i), 32'hFF, '1, 1'b0, $sformatf("partial write of SYNC_COUNT_%0d", i));
    end
    for (int i = 0; i < NUM_SYNC_IDS; i++) reg_write(REG_SYNC_COUNT + 12'(4 * i), 32'h0);

    // Enable of an empty ring: tail and fetch pointer equal, size set
    for (int r = 0; r < NUM_RINGS; r++) begin
      reg_write(ring_reg(r, RING_SIZE), 32'd4);
      reg_write(ring_reg(r, RING_FETCH), 32'h0);
      reg_write(ring_reg(r, RING_TAIL), 32'h0);
      for (int n = 0; n < 64; n++) begin
        reg_write(ring_reg(r, RING_ENABLE), 32'(n[4]));
        reg_strb_check(ring_reg(r, RING_ENABLE), 32'h1, n[5] ? 32'hFFFF_FFFF : 32'hFFFF_FFFE, 4'(n),
                       $sformatf("partial write of RING_%0d_ENABLE", r));
      end
      reg_write(ring_reg(r, RING_ENABLE), 32'h0);
      reg_expect(ring_reg(r, RING_JOBS), '1, 32'h0, "no job from an empty ring");
    end
    reg_expect(REG_ERR_STATUS, '1, 32'h0, "no error from the partial writes");
    $display("NOTE partial strobes: %0d writes, %0d of them change their register", strb_writes, strb_changed);
  endtask

  task automatic run_regs();
    logic [11:0] unmapped[$];
    logic [11:0] read_only[$];
    logic [31:0] config_value;
    logic [31:0] irq_all;
    logic [31:0] data;

    u_mem.set_mode("simple");
    u_mem.clear();
    apply_reset(1'b1, 1'b1, RESET_CYCLES);
    case_max_cycles = 200000;
    start_watchdog(0);

    // Identification
    reg_expect(REG_ID, '1, ID_VALUE, "ID");
    config_value = 32'(BLOCK) | (32'(NUM_CORES) << 8) | (32'(NUM_BANKS) << 12) | (32'(NUM_RINGS) << 20);
    reg_expect(REG_CONFIG, '1, config_value, "CONFIG");

    // Reset values
    reg_expect(REG_STATUS, 32'h5, 32'h0, "STATUS after reset");
    reg_expect(REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after reset");
    reg_expect(REG_IRQ_ENABLE, '1, 32'h0, "IRQ_ENABLE after reset");
    reg_expect(REG_ERR_STATUS, '1, 32'h0, "ERR_STATUS after reset");
    for (int n = 0; n < ERR_ENTRIES; n++) begin
      reg_expect(REG_ERR_CAUSE + 12'(16 * n), '1, 32'h0, "ERR_n_CAUSE after reset");
      reg_expect(REG_ERR_ADDR_LO + 12'(16 * n), '1, 32'h0, "ERR_n_ADDR_LO after reset");
      reg_expect(REG_ERR_ADDR_HI + 12'(16 * n), '1, 32'h0, "ERR_n_ADDR_HI after reset");
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int o = 0; o <= 6; o++) begin
        reg_expect(ring_reg(r, 12'(4 * o)), '1, 32'h0, "ring register after reset");
      end
    end
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      reg_expect(REG_SYNC_COUNT + 12'(4 * i), '1, 32'h0, "SYNC_COUNT after reset");
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int o = 0; o < 4; o++) begin
        reg_expect(REG_BUSY + 12'(16 * e + 4 * o), '1, 32'h0, "engine counter after reset");
      end
    end

    // Unmapped addresses
    unmapped = '{12'h018, 12'h01C, 12'h024, 12'h028, 12'h02C, 12'h03C, 12'h06C, 12'h070,
                 12'h0FC, 12'h11C, 12'h1FC, 12'h240, 12'h2FC, 12'h3F0, 12'hFFC};
    for (int r = NUM_RINGS; r < 4; r++) unmapped.push_back(ring_reg(r, RING_BASE_LO));
    for (int e = NUM_ENGINES; e < 16; e++) unmapped.push_back(REG_BUSY + 12'(16 * e));
    foreach (unmapped[i]) begin
      reg_expect_err(1'b0, unmapped[i], 32'h0, "unmapped read");
      reg_expect_err(1'b1, unmapped[i], 32'hFFFF_FFFF, "unmapped write");
    end

    // Writes to read-only registers are refused and change nothing
    read_only = '{REG_ID, REG_CONFIG, REG_STATUS, REG_ERR_CAUSE, REG_ERR_ADDR_LO,
                  REG_ERR_ADDR_HI, ring_reg(0, RING_JOBS), REG_BUSY, REG_BUSY + 12'h008};
    foreach (read_only[i]) reg_expect_err(1'b1, read_only[i], 32'hFFFF_FFFF, "read-only write");
    reg_expect(REG_ID, '1, ID_VALUE, "ID after a write");
    reg_expect(REG_CONFIG, '1, config_value, "CONFIG after a write");
    reg_expect(ring_reg(0, RING_JOBS), '1, 32'h0, "RING_0_JOBS after a write");
    reg_expect(REG_ERR_CAUSE, '1, 32'h0, "ERR_0_CAUSE after a write");

    // Read and write
    irq_all = 32'h3;
    for (int r = 0; r < NUM_RINGS; r++) irq_all |= 32'(1) << (2 + r);
    reg_write(REG_IRQ_ENABLE, irq_all);
    reg_expect(REG_IRQ_ENABLE, irq_all, irq_all, "IRQ_ENABLE");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    for (int r = 0; r < NUM_RINGS; r++) begin
      reg_write(ring_reg(r, RING_BASE_LO), 32'hFFFF_FFFF);
      reg_expect(ring_reg(r, RING_BASE_LO), '1, 32'hFFFF_FFC0, "RING_BASE_LO low bits");
      reg_write(ring_reg(r, RING_BASE_HI), 32'h0000_00A5);
      reg_expect(ring_reg(r, RING_BASE_HI), 32'hFF, 32'hA5, "RING_BASE_HI");
      reg_write(ring_reg(r, RING_SIZE), 32'(5 + r));
      reg_expect(ring_reg(r, RING_SIZE), 32'hF, 32'(5 + r), "RING_SIZE");
      reg_write(ring_reg(r, RING_TAIL), 32'(16'h1234 + r));
      reg_expect(ring_reg(r, RING_TAIL), 32'hFFFF, 32'(16'h1234 + r), "RING_TAIL");
      reg_write(ring_reg(r, RING_FETCH), 32'(16'h1234 + r));
      reg_expect(ring_reg(r, RING_FETCH), 32'hFFFF, 32'(16'h1234 + r), "RING_FETCH");
    end
    u_apb.apb_write(ring_reg(0, RING_BASE_LO), 32'h1234_5640, data[0]);
    u_apb.apb_write_strb(ring_reg(0, RING_BASE_LO), 32'hAABB_CCDD, 4'b0100, data[0]);
    if (data[0] !== 1'b0) fail("PSLVERR on a partial write");
    reg_expect(ring_reg(0, RING_BASE_LO), '1, 32'h12BB_5640, "partial write of RING_0_BASE_LO");
    run_regs_strobes();
    for (int i = 0; i < NUM_SYNC_IDS; i++) reg_write(REG_SYNC_COUNT + 12'(4 * i), 32'(8'(17 * i + 3)));
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      reg_expect(REG_SYNC_COUNT + 12'(4 * i), 32'hFF, 32'(8'(17 * i + 3)), "SYNC_COUNT");
    end
    for (int i = 0; i < NUM_SYNC_IDS; i++) reg_write(REG_SYNC_COUNT + 12'(4 * i), 32'h0);
    reg_expect(REG_SYNC_COUNT + 12'h004, 32'hFF, 32'h0, "SYNC_COUNT cleared");

    // Ring 0 enabled and empty: base, size and fetch pointer are refused
    reg_write(ring_reg(0, RING_BASE_LO), REGS_RING0_BASE[31:0]);
    reg_write(ring_reg(0, RING_BASE_HI), 32'h0);
    reg_write(ring_reg(0, RING_SIZE), 32'd4);
    reg_write(ring_reg(0, RING_FETCH), 32'h0);
    reg_write(ring_reg(0, RING_TAIL), 32'h0);
    reg_write(ring_reg(0, RING_ENABLE), 32'h1);
    reg_expect_err(1'b1, ring_reg(0, RING_BASE_LO), 32'h0003_0000, "BASE_LO while enabled");
    reg_expect_err(1'b1, ring_reg(0, RING_BASE_HI), 32'h0000_0001, "BASE_HI while enabled");
    reg_expect_err(1'b1, ring_reg(0, RING_SIZE), 32'd6, "SIZE while enabled");
    reg_expect_err(1'b1, ring_reg(0, RING_FETCH), 32'd3, "FETCH while enabled");
    reg_expect(ring_reg(0, RING_BASE_LO), '1, REGS_RING0_BASE[31:0], "BASE_LO kept");
    reg_expect(ring_reg(0, RING_BASE_HI), 32'hFF, 32'h0, "BASE_HI kept");
    reg_expect(ring_reg(0, RING_SIZE), 32'hF, 32'd4, "SIZE kept");
    reg_expect(ring_reg(0, RING_FETCH), 32'hFFFF, 32'h0, "FETCH kept");
    reg_write(ring_reg(0, RING_ENABLE), 32'h0);
    reg_write(ring_reg(0, RING_FETCH), 32'd3);
    reg_expect(ring_reg(0, RING_FETCH), 32'hFFFF, 32'd3, "FETCH while disabled");
    reg_write(ring_reg(0, RING_FETCH), 32'd0);

    // A job with irq and a fence with irq on ring 0
    put_command(REGS_RING0_BASE, 32'h0000_0100 | 32'(OP_JOB), 32'd2);
    put_command(REGS_RING0_BASE + 40'd64, 32'h0000_0100 | 32'(OP_FENCE), 32'd0);
    reg_write(ring_reg(0, RING_ENABLE), 32'h1);
    reg_write(ring_reg(0, RING_TAIL), 32'd2);
    poll_until(ring_reg(0, RING_JOBS), '1, 32'd1, "job on ring 0");
    poll_until(REG_STATUS, 32'h5, 32'h0, "idle after the job");
    reg_expect(REG_IRQ_STATUS, '1, 32'h6, "IRQ_STATUS after a job and fence with irq");
    reg_expect(ring_reg(0, RING_FETCH), 32'hFFFF, 32'd2, "fetch pointer after the job");
    reg_expect(REG_ERR_STATUS, '1, 32'h0, "no error after the job");
    expect_irq_pin(1'b0, "interrupt masked");
    reg_write(REG_IRQ_ENABLE, 32'h4);
    expect_irq_pin(1'b1, "job-done interrupt enabled");
    reg_write(REG_IRQ_STATUS, 32'h2);
    reg_expect(REG_IRQ_STATUS, '1, 32'h4, "IRQ_STATUS after clearing fence");
    expect_irq_pin(1'b1, "job-done interrupt still pending");
    reg_write(REG_IRQ_STATUS, 32'h0);
    reg_expect(REG_IRQ_STATUS, '1, 32'h4, "IRQ_STATUS after writing zero");
    reg_write(REG_IRQ_STATUS, 32'h4);
    reg_expect(REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after clearing job done");
    expect_irq_pin(1'b0, "interrupt cleared");

    // Framing error on ring 1: the ring stops at the bad command
    put_command(REGS_RING1_BASE, 32'(OP_FENCE), 32'd0);
    reg_write(ring_reg(1, RING_BASE_LO), REGS_RING1_BASE[31:0]);
    reg_write(ring_reg(1, RING_BASE_HI), 32'h0);
    reg_write(ring_reg(1, RING_SIZE), 32'd4);
    reg_write(ring_reg(1, RING_FETCH), 32'h0);
    reg_write(ring_reg(1, RING_TAIL), 32'h1);
    reg_write(ring_reg(1, RING_ENABLE), 32'h1);
    poll_until(REG_ERR_STATUS, 32'h107, 32'h1, "framing error logged");
    reg_expect(REG_ERR_CAUSE, 32'h0000_003F, 32'h0000_0015, "framing error cause and ring");
    reg_expect(REG_ERR_CAUSE, 32'hFFFF_0000, 32'h0, "framing error command index");
    reg_expect(ring_reg(1, RING_ENABLE), 32'h1, 32'h0, "ring 1 disabled by the framing error");
    reg_expect(ring_reg(1, RING_FETCH), 32'hFFFF, 32'h0, "ring 1 fetch pointer at the bad command");
    reg_expect(ring_reg(1, RING_JOBS), '1, 32'h0, "ring 1 jobs");
    reg_expect(REG_IRQ_STATUS, '1, 32'h1, "error interrupt status");
    expect_irq_pin(1'b0, "error interrupt masked");
    reg_write(REG_IRQ_ENABLE, 32'h1);
    expect_irq_pin(1'b1, "error interrupt enabled");
    reg_write(REG_IRQ_STATUS, 32'h1);
    expect_irq_pin(1'b0, "error interrupt cleared");

    // Log overflow: every enable refetches the bad command
    for (int i = 0; i < 4; i++) begin
      reg_write(ring_reg(1, RING_ENABLE), 32'h1);
      poll_until(ring_reg(1, RING_ENABLE), 32'h1, 32'h0, "ring 1 disabled again");
    end
    poll_until(REG_ERR_STATUS, 32'h107, 32'h104, "error log full with overflow");
    reg_write(REG_ERR_STATUS, 32'h8000_0000);
    reg_expect(REG_ERR_STATUS, 32'h107, 32'h0, "error log cleared");
    reg_write(REG_IRQ_STATUS, irq_all);
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // Abort with no job running has no effect
    reg_write(REG_CONTROL, 32'h1);
    repeat (100) @(posedge i_clk);
    reg_expect(REG_ERR_STATUS, '1, 32'h0, "abort with no job");
    reg_expect(REG_IRQ_STATUS, '1, 32'h0, "abort with no job, interrupts");
    reg_expect(ring_reg(0, RING_JOBS), '1, 32'h1, "ring 0 jobs after abort");

    // Another job on ring 0 still runs
    put_command(REGS_RING0_BASE + 40'd128, 32'(OP_JOB), 32'd1);
    reg_write(ring_reg(0, RING_TAIL), 32'd3);
    poll_until(ring_reg(0, RING_JOBS), '1, 32'd2, "second job on ring 0");
    reg_expect(REG_IRQ_STATUS, '1, 32'h0, "job without irq");

    // Counters of every engine are readable
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int o = 0; o < 4; o++) begin
        reg_read(REG_BUSY + 12'(16 * e + 4 * o), data);
        $display("NOTE engine %0d counter %0d: %0d", e, o, data);
      end
    end
    watchdog_on = 1'b0;
  endtask
