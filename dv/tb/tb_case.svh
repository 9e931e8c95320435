// ============================================================================
// tb_case.svh  Case loading, ring programming and test modes
// ============================================================================

  // ==========================================================================
  // Case description
  // ==========================================================================
  string           case_dir;
  string           case_name;
  int unsigned     case_block = 0;
  longint unsigned case_max_cycles = 0;
  int unsigned     case_errors = 0;
  int              case_cause = -1;
  bit              ring_used [NUM_RINGS];
  logic [39:0]     ring_base [NUM_RINGS];
  int unsigned     ring_log2 [NUM_RINGS];
  logic [15:0]     ring_tail [NUM_RINGS];
  logic [31:0]     ring_jobs [NUM_RINGS];
  bit              seen_block = 1'b0;
  bit              seen_cycles = 1'b0;
  bit              seen_errors = 1'b0;

  longint unsigned doorbell_cycle = 0;
  logic [31:0]     poll_jobs = '0;
  logic [31:0]     poll_err = '0;
  logic [31:0]     poll_status = '0;
  longint unsigned done_cycle = 0;

  // Whitespace-separated fields of one line, comments removed
  function automatic void split(input string line, ref string fields[$]);
    string field;
    fields.delete();
    field = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") break;
      if (line[i] == " " || line[i] == 8'd9 || line[i] == 8'd10 || line[i] == 8'd13) begin
        if (field.len() != 0) fields.push_back(field);
        field = "";
      end else begin
        field = {field, string'(line[i])};
      end
    end
    if (field.len() != 0) fields.push_back(field);
  endfunction

  // Decimal, or hexadecimal with 0x
  function automatic logic [63:0] to_num(input string text, input string line);
    logic [63:0] value;
    int          count;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) begin
      count = $sscanf(text.substr(2, text.len() - 1), "%h", value);
    end else begin
      count = $sscanf(text, "%d", value);
    end
    if (count != 1) $fatal(1, "tb_top: bad number '%s' in: %s", text, line);
    return value;
  endfunction

  function automatic logic [1:0] to_resp(input string text, input string line);
    if (text == "slverr") return 2'b10;
    if (text == "decerr") return 2'b11;
    $fatal(1, "tb_top: bad response '%s' in: %s", text, line);
    return 2'b00;
  endfunction

  task automatic read_cfg();
    int    fd;
    string line;
    string fields[$];
    int    ring;
    int    slash;
    for (int r = 0; r < NUM_RINGS; r++) ring_used[r] = 1'b0;
    fd = $fopen({case_dir, "/case.cfg"}, "r");
    if (fd == 0) $fatal(1, "tb_top: cannot open %s/case.cfg", case_dir);
    while ($fgets(line, fd) > 0) begin
      split(line, fields);
      if (fields.size() == 0) continue;
      if (fields[0] == "block" && fields.size() == 2) begin
        case_block = int'(to_num(fields[1], line));
        seen_block = 1'b1;
      end else if (fields[0] == "max_cycles" && fields.size() == 2) begin
        case_max_cycles = to_num(fields[1], line);
        seen_cycles = 1'b1;
      end else if (fields[0] == "errors" && fields.size() == 2) begin
        case_errors = int'(to_num(fields[1], line));
        seen_errors = 1'b1;
      end else if (fields[0] == "error_cause" && fields.size() == 2) begin
        case_cause = int'(to_num(fields[1], line));
      end else if (fields[0] == "ring" && fields.size() == 6) begin
        ring = int'(to_num(fields[1], line));
        if (ring < 0 || ring >= NUM_RINGS) $fatal(1, "tb_top: ring %0d not in this build: %s", ring, line);
        ring_used[ring] = 1'b1;
        ring_base[ring] = 40'(to_num(fields[2], line));
        ring_log2[ring] = int'(to_num(fields[3], line));
        ring_tail[ring] = 16'(to_num(fields[4], line));
        ring_jobs[ring] = 32'(to_num(fields[5], line));
      end else if (fields[0] == "inject_read" && fields.size() == 3) begin
        // Error response on the Nth read burst (1-based)
        u_mem.set_error_read(int'(to_num(fields[1], line)), to_resp(fields[2], line));
      end else if (fields[0] == "inject_range" && fields.size() == 4) begin
        // Error response on every burst touching the byte range
        u_mem.set_error_range(40'(to_num(fields[1], line)), 40'(to_num(fields[2], line)),
                              to_resp(fields[3], line));
      end else begin
        $fatal(1, "tb_top: unknown line in %s/case.cfg: %s", case_dir, line);
      end
    end
    $fclose(fd);
    if (!seen_block || !seen_cycles || !seen_errors) begin
      $fatal(1, "tb_top: %s/case.cfg lacks block, max_cycles or errors", case_dir);
    end
    if (case_block != BLOCK) begin
      $fatal(1, "tb_top: case %s is for block %0d, the build has %0d", case_dir, case_block, BLOCK);
    end
    while (case_dir.len() > 1 && case_dir[case_dir.len() - 1] == "/") begin
      case_dir = case_dir.substr(0, case_dir.len() - 2);
    end
    case_name = case_dir;
    slash = -1;
    for (int i = 0; i < case_dir.len(); i++) if (case_dir[i] == "/") slash = i;
    if (slash >= 0 && slash < case_dir.len() - 1) case_name = case_dir.substr(slash + 1, case_dir.len() - 1);
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    u_apb.apb_write(addr, data, err);
    if (err !== 1'b0) fail($sformatf("PSLVERR on write of 0x%08h to 0x%03h", data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    u_apb.apb_read(addr, data, err);
    if (err !== 1'b0) fail($sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
                     what, addr, data, value, mask));
    end
  endtask

  function automatic logic [11:0] ring_reg(input int ring, input logic [11:0] offset);
    return REG_RING + 12'(32 * ring) + offset;
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The tasks leave the reset released at a rising edge, so the caller runs
  // in the first cycle with i_rst_n high.
  task automatic apply_reset(input bit npu, input bit memory, input int unsigned cycles);
    u_apb.idle();
    if (npu) i_rst_n <= 1'b0;
    if (memory) mem_rst_n <= 1'b0;
    i_stop_req <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    i_rst_n   <= 1'b1;
    mem_rst_n <= 1'b1;
  endtask

  // An access attempt held across the reset: PREADY must stay low (checked
  // by the reset assertion) and the write must not land.
  task automatic reset_with_access(input bit memory);
    u_apb.idle();
    i_rst_n <= 1'b0;
    if (memory) mem_rst_n <= 1'b0;
    i_stop_req <= 1'b0;
    @(posedge i_clk);
    u_apb.hold_access(REG_IRQ_ENABLE, 32'h0000_0001, RESET_CYCLES);
    i_rst_n   <= 1'b1;
    mem_rst_n <= 1'b1;
  endtask

  // ==========================================================================
  // Case run
  // ==========================================================================
  task automatic load_memory();
    int unsigned lines;
    u_mem.clear();
    u_mem.load_hex({case_dir, "/mem.hex"}, lines);
    if (lines == 0) $fatal(1, "tb_top: %s/mem.hex is empty", case_dir);
  endtask

  task automatic start_rings();
    logic [31:0] irq_mask;
    irq_mask = 32'h3;
    for (int r = 0; r < NUM_RINGS; r++) irq_mask |= 32'(1) << (2 + r);
    reg_write(REG_IRQ_ENABLE, irq_mask);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (!ring_used[r]) continue;
      reg_write(ring_reg(r, RING_BASE_LO), ring_base[r][31:0]);
      reg_write(ring_reg(r, RING_BASE_HI), 32'(ring_base[r][39:32]));
      reg_write(ring_reg(r, RING_SIZE), ring_log2[r]);
      reg_write(ring_reg(r, RING_FETCH), 32'h0);
      reg_write(ring_reg(r, RING_ENABLE), 32'h1);
    end
    doorbell_cycle = cycle;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_used[r]) reg_write(ring_reg(r, RING_TAIL), 32'(ring_tail[r]));
    end
  endtask

  // Polls until every ring has its jobs, the error log holds its entries and
  // the design reports no work.
  task automatic wait_done();
    logic [31:0] data;
    logic [31:0] err_want;
    bit          done;
    err_want = 32'((case_errors > ERR_ENTRIES) ? ERR_ENTRIES : case_errors);
    if (case_errors > ERR_ENTRIES) err_want |= 32'h100;
    forever begin
      done = 1'b1;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!ring_used[r]) continue;
        reg_read(ring_reg(r, RING_JOBS), data);
        poll_jobs = data;
        if (data > ring_jobs[r]) fail($sformatf("ring %0d completed %0d jobs, expected %0d", r, data, ring_jobs[r]));
        if (data != ring_jobs[r]) done = 1'b0;
      end
      if (done) begin
        reg_read(REG_ERR_STATUS, data);
        poll_err = data;
        if ((data & 32'h107) != err_want) done = 1'b0;
      end
      if (done) begin
        reg_read(REG_STATUS, data);
        poll_status = data;
        if (data[0] || data[2]) done = 1'b0;
      end
      if (done) break;
    end
    done_cycle = cycle;
  endtask

  // Interrupt bits that the ring's jobs must raise, from the commands in
  // memory: job done of ring r for a JOB with irq, fence for a FENCE with irq.
  function automatic logic [31:0] expected_irq(output bit consistent);
    logic [31:0] bits;
    logic [15:0] pointer;
    logic [15:0] length;
    logic [39:0] slot;
    logic [7:0]  flags;
    logic [31:0] index;
    int unsigned jobs;
    consistent = 1'b1;
    bits = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (!ring_used[r]) continue;
      pointer = 16'h0;
      jobs = 0;
      while (pointer != ring_tail[r] && jobs <= 65536) begin
        index = 32'(pointer) & ((32'd1 << ring_log2[r]) - 32'd1);
        slot = ring_base[r] + 40'(64 * index);
        if (u_mem.read_byte(slot) != OP_JOB) begin
          consistent = 1'b0;
          break;
        end
        flags = u_mem.read_byte(slot + 40'd1) & 8'h01;
        if (flags != 8'h00) bits |= 32'(1) << (2 + r);
        length = {u_mem.read_byte(slot + 40'd5), u_mem.read_byte(slot + 40'd4)};
        if (length == 16'h0) begin
          consistent = 1'b0;
          break;
        end
        for (int c = 1; c < int'(length); c++) begin
          index = (32'(pointer) + 32'(c)) & ((32'd1 << ring_log2[r]) - 32'd1);
          slot = ring_base[r] + 40'(64 * index);
          flags = u_mem.read_byte(slot + 40'd1) & 8'h01;
          if (u_mem.read_byte(slot) == OP_FENCE && flags != 8'h00) bits |= 32'h2;
        end
        pointer = pointer + length;
        jobs++;
      end
      if (jobs != ring_jobs[r]) consistent = 1'b0;
    end
    return bits;
  endfunction

  task automatic check_case(input logic [31:0] irq_want, input bit irq_known);
    logic [31:0] data;
    logic [31:0] irq_status;
    logic [31:0] irq_enable;
    int unsigned mismatches;
    int unsigned checked;

    // Error log
    reg_read(REG_ERR_STATUS, data);
    if (int'(data[2:0]) != ((case_errors > ERR_ENTRIES) ? ERR_ENTRIES : case_errors) ||
        data[8] != (case_errors > ERR_ENTRIES)) begin
      fail($sformatf("ERR_STATUS 0x%08h, expected %0d errors", data, case_errors));
    end
    if (case_cause >= 0) begin
      reg_expect(REG_ERR_CAUSE, 32'hF, 32'(case_cause), "first error cause");
    end

    // Interrupts
    reg_read(REG_IRQ_STATUS, irq_status);
    reg_read(REG_IRQ_ENABLE, irq_enable);
    if (irq_status[0] != (case_errors != 0)) begin
      fail($sformatf("IRQ_STATUS 0x%08h, error bit should be %0d", irq_status, case_errors != 0));
    end
    if (irq_known && irq_status[31:1] != irq_want[31:1]) begin
      fail($sformatf("IRQ_STATUS 0x%08h, expected 0x%08h from the commands", irq_status, irq_want));
    end
    if (o_irq !== |(irq_status & irq_enable)) begin
      fail($sformatf("o_irq %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", o_irq, irq_status, irq_enable));
    end

    // Rings
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (!ring_used[r]) continue;
      reg_expect(ring_reg(r, RING_JOBS), '1, ring_jobs[r], "completed jobs");
      if (case_errors == 0) begin
        reg_expect(ring_reg(r, RING_FETCH), 32'hFFFF, 32'(ring_tail[r]), "fetch pointer at the tail");
        reg_expect(ring_reg(r, RING_ENABLE), 32'h1, 32'h1, "ring still enabled");
      end
    end

    // Idle design and bus
    reg_expect(REG_STATUS, 32'h5, 32'h0, "STATUS busy and job running");
    repeat (2) @(posedge i_clk);
    if (u_mem.reads_outstanding() != 0 || u_mem.writes_outstanding() != 0 ||
        u_mem.w_beats_pending() != 0) begin
      fail($sformatf("bursts outstanding at the end: %0d reads, %0d writes, %0d write beats",
                     u_mem.reads_outstanding(), u_mem.writes_outstanding(), u_mem.w_beats_pending()));
    end
    if (o_axi_arvalid || o_axi_awvalid || o_axi_wvalid) fail("AXI request valid at the end");

    // Memory
    u_mem.compare_hex({case_dir, "/expect.hex"}, mismatches, checked);
    if (checked == 0 && case_errors == 0) fail("expect.hex checks no byte");
    if (mismatches != 0) fail($sformatf("%0d of %0d checked bytes differ", mismatches, checked));
  endtask

  // ==========================================================================
  // Flows
  // ==========================================================================
  bit flow_done = 1'b0;

  task automatic run_flow();
    flow_done = 1'b0;
    start_rings();
    wait_done();
    flow_done = 1'b1;
  endtask

  task automatic start_watchdog(input longint unsigned extra);
    run_start   = cycle;
    budget      = case_max_cycles + extra;
    watchdog_on = 1'b1;
  endtask

  // A complete run from a reset design, returning its cycles
  task automatic run_checked(output longint unsigned cycles);
    logic [31:0] irq_want;
    bit          irq_known;
    load_memory();
    irq_want = (case_errors == 0) ? expected_irq(irq_known) : 32'h0;
    if (case_errors == 0 && !irq_known) begin
      fail("the ring contents do not give the case's job count");
    end
    if (case_errors != 0) irq_known = 1'b0;
    start_watchdog(0);
    mark_traffic();
    run_flow();
    cycles = done_cycle - doorbell_cycle;
    check_case(irq_want, irq_known);
    watchdog_on = 1'b0;
  endtask

  // First cycle out of reset: an ID read and a doorbell
  task automatic first_cycle_access();
    logic [31:0] data;
    logic        err;
    int          ring;
    u_apb.apb_read(REG_ID, data, err);
    if (err !== 1'b0 || data !== ID_VALUE) begin
      fail($sformatf("first access after reset: ID 0x%08h, PSLVERR %b", data, err));
    end
    ring = 0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) if (ring_used[r]) ring = r;
    reg_write(ring_reg(ring, RING_TAIL), 32'(ring_tail[ring]));
    reg_expect(ring_reg(ring, RING_TAIL), 32'hFFFF, 32'(ring_tail[ring]), "doorbell after reset");
    reg_expect(REG_IRQ_ENABLE, '1, 32'h0, "write held across the reset");
  endtask

  // Starts the flow and stops at a random point with traffic open
  task automatic run_until_midpoint(input longint unsigned calibrated,
                                    output longint unsigned stopped_at);
    longint unsigned target;
    longint unsigned waited;
    target = 8 + longint'($urandom_range(int'(calibrated * 3 / 4), int'(calibrated / 8)));
    void'($value$plusargs("stop_at=%d", target));
    load_memory();
    start_watchdog(0);
    flow_done = 1'b0;
    fork
      run_flow();
    join_none
    wait (doorbell_cycle != 0 && cycle >= doorbell_cycle + target || flow_done);
    waited = 0;
    while (!flow_done && rd_open == 0 && wr_open == 0 && waited < calibrated) begin
      @(posedge i_clk);
      waited++;
    end
    @(posedge i_clk);
    stopped_at = cycle - doorbell_cycle;
    if (flow_done) $display("NOTE run ended before the stop point %0d", target);
    $display("NOTE stop point %0d cycles after the doorbell, %0d reads and %0d writes open",
             stopped_at, rd_open, wr_open);
  endtask

  task automatic run_case_mode(input string test_mode);
    longint unsigned cycles;
    longint unsigned stopped_at;
    string           memory_mode;
    int unsigned     hold;
    int unsigned     waited;
    logic [31:0]     irq_want;
    bit              irq_known;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_top: +case=DIR missing");
    case (test_mode)
      "normal", "random_init": memory_mode = "simple";
      "fixed": memory_mode = "fixed";
      "backpressure", "reset_mid", "quiesce_reset", "quiesce": memory_mode = "random";
      default: $fatal(1, "tb_top: unknown mode %s", test_mode);
    endcase
    void'($value$plusargs("axi=%s", memory_mode));
    u_mem.set_mode(memory_mode);
    read_cfg();
    $display("NOTE case %s mode %s memory %s", case_name, test_mode, memory_mode);

    apply_reset(1'b1, 1'b1, RESET_CYCLES);
    run_checked(cycles);
    if (test_mode == "fixed") report_perf(cycles);

    if (test_mode == "reset_mid") begin
      doorbell_cycle = 0;
      apply_reset(1'b1, 1'b1, RESET_CYCLES);
      run_until_midpoint(cycles, stopped_at);
      $display("NOTE reset %0d cycles after the doorbell", stopped_at);
      disable fork;
      watchdog_on = 1'b0;
      reset_with_access(1'b1);
      first_cycle_access();
      run_checked(cycles);
    end else if (test_mode == "quiesce_reset" || test_mode == "quiesce") begin
      doorbell_cycle = 0;
      apply_reset(1'b1, 1'b1, RESET_CYCLES);
      run_until_midpoint(cycles, stopped_at);
      $display("NOTE stop request %0d cycles after the doorbell", stopped_at);
      budget = budget + 20000;
      i_stop_req <= 1'b1;
      waited = 0;
      while (o_idle_ack !== 1'b1) begin
        @(posedge i_clk);
        waited++;
        if (waited > 20000) $fatal(1, "tb_top: no idle acknowledge within 20000 cycles");
      end
      hold = $urandom_range(300, 20);
      repeat (hold) begin
        @(posedge i_clk);
        if (o_idle_ack !== 1'b1) fail("idle acknowledge dropped while stopped");
      end
      if (u_mem.reads_outstanding() != 0 || u_mem.writes_outstanding() != 0) begin
        fail("bursts outstanding in the memory while idle is acknowledged");
      end
      $display("NOTE idle acknowledged %0d cycles after the stop, held %0d", waited, hold);
      if (test_mode == "quiesce") begin
        i_stop_req <= 1'b0;
        wait (flow_done);
        cycles = done_cycle - doorbell_cycle;
        irq_want = (case_errors == 0) ? expected_irq(irq_known) : 32'h0;
        check_case(irq_want, irq_known && case_errors == 0);
        watchdog_on = 1'b0;
      end else begin
        disable fork;
        watchdog_on = 1'b0;
        // The memory keeps running: only the design is reset
        reset_with_access(1'b0);
        first_cycle_access();
        run_checked(cycles);
      end
    end
    finish_test(case_name, cycles);
  endtask

  task automatic report_perf(input longint unsigned cycles);
    real             occupancy;
    longint unsigned beats;
    beats = r_beats - mark.r_beats;
    occupancy = (beats == 0) ? 0.0 : real'(beats) / real'(r_last - r_first_mark + 1);
    $display("PERF case=%s cycles=%0d ar_bursts=%0d ar_beats=%0d r_beats=%0d r_span=%0d r_occupancy=%.3f aw_bursts=%0d w_beats=%0d b=%0d",
             case_name, cycles, ar_bursts - mark.ar_bursts, ar_beats - mark.ar_beats, beats,
             r_last - r_first_mark + 1, occupancy, aw_bursts - mark.aw_bursts,
             w_beats - mark.w_beats, b_count - mark.b_count);
  endtask
