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
  logic [15:0]     ring_start [NUM_RINGS];
  logic [31:0]     ring_jobs [NUM_RINGS];

  // Tail written at the doorbell when the host steps post the rest later,
  // and jobs that the host moves the fetch pointer past
  bit              ring_doorbell_set [NUM_RINGS];
  logic [15:0]     ring_doorbell [NUM_RINGS];
  int              skip_ring [$];
  logic [15:0]     skip_from [$];
  logic [15:0]     skip_to [$];
  bit              seen_block = 1'b0;
  bit              seen_cycles = 1'b0;
  bit              seen_errors = 1'b0;

  // Memory settings and performance targets of the case
  string           case_memory = "";
  int              case_rd_latency = -1;
  longint unsigned perf_mac_rows = 0;
  real             perf_mac_target = 0.0;
  real             perf_bus_target = 0.0;
  bit              perf_case = 1'b0;

  // Interleave mode: the case's reads never have two IDs ready together, or
  // an error response must come while a burst of another ID is open
  bit              interleave_none = 1'b0;
  bit              interleave_error = 1'b0;

  // Sync cases, see the program writer of the SIGNAL and WAIT cases
  bit              sync_case = 1'b0;
  int unsigned     sync_signals = 0;
  int              peer_reset_start = -1;
  int unsigned     peer_reset_length = 0;
  int              abort_signals = -1;
  int unsigned     abort_delay = 0;
  int unsigned     apb_sync_ids[$];
  int              abort_state = 0;
  longint unsigned abort_mark = 0;
  int unsigned     apb_sync_next = 0;
  logic [7:0]      apb_sync_value [NUM_SYNC_IDS];
  int unsigned     apb_sync_accesses = 0;
  int unsigned     peer_received_mark = 0;
  int unsigned     peer_sent_mark = 0;

  // Peer reset in mid-traffic: transfers each way before it, its length, the
  // tail that the host posts after its recovery
  bit              mid_case = 1'b0;
  int unsigned     mid_in = 0;
  int unsigned     mid_out = 0;
  int unsigned     mid_length = 0;
  logic [15:0]     mid_tail = '0;
  int              mid_state = 0;
  logic [SYNC_ID_W-1:0]   mid_req_id = '0;
  logic [SYNC_PEER_W-1:0] mid_req_peer = '0;
  int unsigned     mid_received = 0;
  int unsigned     mid_queued = 0;
  longint unsigned mid_in_mark = 0;
  longint unsigned mid_out_mark = 0;
  int unsigned     sync_in_by_id [NUM_SYNC_IDS];
  int unsigned     sync_in_base [NUM_SYNC_IDS];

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
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_used[r]  = 1'b0;
      ring_start[r] = 16'h0;
    end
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
      end else if (fields[0] == "ring_start" && fields.size() == 3) begin
        // Fetch pointer that the ring starts from, so that its jobs can wrap
        ring = int'(to_num(fields[1], line));
        if (ring < 0 || ring >= NUM_RINGS) $fatal(1, "tb_top: ring %0d not in this build: %s", ring, line);
        ring_start[ring] = 16'(to_num(fields[2], line));
      end else if (fields[0] == "inject_read" && fields.size() == 3) begin
        // Error response on the Nth read burst (1-based)
        u_mem.set_error_read(int'(to_num(fields[1], line)), to_resp(fields[2], line));
      end else if (fields[0] == "inject_range" && fields.size() == 4) begin
        // Error response on every burst touching the byte range
        u_mem.set_error_range(40'(to_num(fields[1], line)), 40'(to_num(fields[2], line)),
                              to_resp(fields[3], line));
      end else if (fields[0] == "sync_peer" && fields.size() == 2) begin
        sync_case = 1'b1;
        u_peer.own_number = int'(to_num(fields[1], line));
      end else if (fields[0] == "sync_signals" && fields.size() == 2) begin
        sync_signals = int'(to_num(fields[1], line));
      end else if (fields[0] == "peer" && fields.size() == 3 && fields[1] == "signal") begin
        u_peer.add(u_peer.OP_SIGNAL, int'(to_num(fields[2], line)));
      end else if (fields[0] == "peer" && fields.size() == 3 && fields[1] == "wait") begin
        u_peer.add(u_peer.OP_WAIT, int'(to_num(fields[2], line)));
      end else if (fields[0] == "peer" && fields.size() == 2 && fields[1] == "hold") begin
        u_peer.add(u_peer.OP_HOLD, 0);
      end else if (fields[0] == "peer_reset" && fields.size() == 3) begin
        peer_reset_start  = int'(to_num(fields[1], line));
        peer_reset_length = int'(to_num(fields[2], line));
      end else if (fields[0] == "peer_reset_mid" && fields.size() == 5) begin
        mid_case   = 1'b1;
        mid_in     = int'(to_num(fields[1], line));
        mid_out    = int'(to_num(fields[2], line));
        mid_length = int'(to_num(fields[3], line));
        mid_tail   = 16'(to_num(fields[4], line));
      end else if (fields[0] == "peer_latency" && fields.size() == 3) begin
        u_peer.ack_max  = int'(to_num(fields[1], line));
        u_peer.send_max = int'(to_num(fields[2], line));
      end else if (fields[0] == "host_abort" && fields.size() == 3) begin
        abort_signals = int'(to_num(fields[1], line));
        abort_delay   = int'(to_num(fields[2], line));
      end else if (fields[0] == "apb_sync" && fields.size() >= 2) begin
        for (int i = 1; i < fields.size(); i++) apb_sync_ids.push_back(int'(to_num(fields[i], line)));
      end else if (fields[0] == "memory" && fields.size() == 2) begin
        case_memory = fields[1];
      end else if (fields[0] == "read_latency" && fields.size() == 2) begin
        case_rd_latency = int'(to_num(fields[1], line));
      end else if (fields[0] == "perf_mac" && fields.size() == 3) begin
        // Streamed-row cycles of the work, and the utilization target in percent
        perf_mac_rows   = to_num(fields[1], line);
        perf_mac_target = real'(to_num(fields[2], line)) / 100.0;
        perf_case       = 1'b1;
      end else if (fields[0] == "perf_bus" && fields.size() == 2) begin
        perf_bus_target = real'(to_num(fields[1], line)) / 100.0;
        perf_case       = 1'b1;
      end else if (fields[0] == "interleave_none" && fields.size() == 1) begin
        interleave_none = 1'b1;
      end else if (fields[0] == "interleave_error" && fields.size() == 1) begin
        interleave_error = 1'b1;
      end else if (abort_cfg_line(fields, line)) begin
      end else if (ring_cfg_line(fields, line)) begin
      end else if (host_cfg_line(fields, line)) begin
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
    peer_rst_n <= 1'b0;
    i_stop_req <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    i_rst_n    <= 1'b1;
    mem_rst_n  <= 1'b1;
    peer_rst_n <= 1'b1;
  endtask

  // An access attempt held across the reset: PREADY must stay low (checked
  // by the reset assertion) and the write must not land.
  // In a sync case the peer is reset with the design and then sends a signal
  // on an otherwise unused ID while the design is still in reset, so that
  // its request is high in the first cycle after the reset.

  task automatic reset_with_access(input bit memory);
    u_apb.idle();
    if (sync_case) begin
      u_peer.send_max = 0;
      u_peer.paused   = 1'b1;
    end
    i_rst_n <= 1'b0;
    if (memory) mem_rst_n <= 1'b0;
    peer_rst_n <= 1'b0;
    i_stop_req <= 1'b0;
    @(posedge i_clk);
    if (sync_case) begin
      peer_rst_n <= 1'b1;
      u_peer.inject(RESET_SIGNAL_ID);
    end
    u_apb.hold_access(REG_IRQ_ENABLE, 32'h0000_0001, RESET_CYCLES);
    i_rst_n    <= 1'b1;
    mem_rst_n  <= 1'b1;
    peer_rst_n <= 1'b1;
  endtask

  // The signal held across the reset is counted once, after the reset
  task automatic check_reset_signal();
    logic [31:0] data;
    if (!sync_case) return;
    if (sync_req_first !== 1'b1) fail("the peer's request was not pending after the reset");
    for (int i = 0; i < 100 && i_sync_in_req; i++) @(posedge i_clk);
    reg_expect(REG_SYNC_COUNT + 12'(4 * RESET_SIGNAL_ID), '1, 32'd1, "signal held across the reset");
    reg_write(REG_SYNC_COUNT + 12'(4 * RESET_SIGNAL_ID), 32'd0);
    u_peer.send_max = 40;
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
      reg_write(ring_reg(r, RING_FETCH), 32'(ring_start[r]));
      reg_write(ring_reg(r, RING_ENABLE), 32'h1);
    end
    doorbell_cycle = cycle;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_used[r]) reg_write(ring_reg(r, RING_TAIL), 32'(ring_doorbell_set[r] ? ring_doorbell[r] : ring_tail[r]));
    end
  endtask

  // Polls until every ring has its jobs, the error log holds its entries and
  // the design reports no work.
  task automatic wait_done();
    logic [31:0] data;
    logic [31:0] err_want;
    bit          done;
    bit          over;
    over = 1'b0;
    err_want = 32'((case_errors > ERR_ENTRIES) ? ERR_ENTRIES : case_errors);
    if (case_errors > ERR_ENTRIES) err_want |= 32'h100;
    forever begin
      done = 1'b1;
      if (sync_case) begin
        sync_poll();
        done = u_peer.done() && abort_state != 2;
      end
      abort_poll();
      host_sample();
      if (host_abort_state == 1 || host_abort_state == 2) done = 1'b0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!ring_used[r]) continue;
        reg_read(ring_reg(r, RING_JOBS), data);
        poll_jobs = data;
        if (data > ring_jobs[r]) begin
          fail($sformatf("ring %0d completed %0d jobs, expected %0d", r, data, ring_jobs[r]));
          over = 1'b1;
        end
        if (data != ring_jobs[r]) done = 1'b0;
      end
      // A count past the case's never comes back, so the checks follow at once
      if (over) break;
      // A case that expects no error stops at the first log entry, rather
      // than waiting for jobs that the abort has ended to the watchdog
      if (!done && case_errors == 0 && !sync_case) begin
        reg_read(REG_ERR_STATUS, data);
        poll_err = data;
        if (data[2:0] != 3'd0) begin
          reg_read(REG_ERR_CAUSE, data);
          fail($sformatf("unexpected error log entry: cause %0d, ring %0d, command %0d",
                         data[3:0], data[5:4], data[31:16]));
          break;
        end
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
        if (sync_case && !data[3]) done = 1'b0;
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
    bit          skipped;
    consistent = 1'b1;
    bits = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (!ring_used[r]) continue;
      pointer = ring_start[r];
      jobs = 0;
      while (pointer != ring_tail[r] && jobs <= 65536) begin
        // The jobs that the host skips with a write of the fetch pointer
        if (rd_refetch && r == rd_ring && pointer == rd_next) begin
          pointer = rd_refetch_to;
          continue;
        end
        skipped = 1'b0;
        foreach (skip_ring[i]) begin
          if (!skipped && skip_ring[i] == r && skip_from[i] == pointer) begin
            pointer = skip_to[i];
            skipped = 1'b1;
          end
        end
        if (skipped) continue;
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
    string       dump_path;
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

    check_sync();
    check_abort();
    check_host();

    // Memory
    u_mem.compare_hex({case_dir, "/expect.hex"}, mismatches, checked);
    if ($value$plusargs("dump=%s", dump_path)) u_mem.dump_hex({case_dir, "/expect.hex"}, dump_path);
    if (checked == 0 && case_errors == 0) fail("expect.hex checks no byte");
    if (mismatches != 0) fail($sformatf("%0d of %0d checked bytes differ", mismatches, checked));
  endtask

  // ==========================================================================
  // Flows
  // ==========================================================================
  bit flow_done = 1'b0;

  task automatic run_flow();
    flow_done = 1'b0;
    sync_start();
    abort_start();
    ring_disable_start();
    host_start();
    start_rings();
    ring_disable_flow();
    host_flow();
    wait_done();
    host_end();
    ring_disable_end();
    if (ff_ring >= 0) begin
      fetch_recover();
      wait_done();
    end
    flow_done = 1'b1;
  endtask

  // ==========================================================================
  // Sync cases
  // ==========================================================================

  // Every run starts with the peer program from its beginning
  task automatic sync_start();
    if (!sync_case) return;
    abort_state = (abort_signals >= 0) ? 1 : 0;
    peer_received_mark = u_peer.received;
    peer_sent_mark     = u_peer.sent;
    u_peer.released = 1'b0;
    foreach (apb_sync_ids[i]) apb_sync_value[apb_sync_ids[i]] = 8'h00;
    peer_rst_n <= 1'b0;
    @(posedge i_clk);
    u_peer.paused = 1'b0;
    if (mid_case) begin
      u_peer.released = 1'b1;
      mid_in_mark  = sync_in_count;
      mid_out_mark = sync_out_count;
      foreach (sync_in_by_id[i]) sync_in_base[i] = sync_in_by_id[i];
      mid_state = 1;
      fork
        peer_reset_mid();
      join_none
    end
    if (peer_reset_start != 0) peer_rst_n <= 1'b1;
    if (peer_reset_start >= 0) begin
      fork
        begin
          if (peer_reset_start > 0) begin
            repeat (peer_reset_start) @(posedge i_clk);
            peer_rst_n <= 1'b0;
          end
          repeat (peer_reset_length) @(posedge i_clk);
          peer_rst_n <= 1'b1;
        end
      join_none
    end
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n && i_sync_in_req && o_sync_in_ack) sync_in_by_id[i_sync_in_id]++;
  end

  // The peer is reset once, at an edge where the design's request waits for
  // its acknowledge and the peer holds signals it has not sent. It then
  // holds its program until the host releases it.
  task automatic peer_reset_mid();
    forever begin
      @(posedge i_clk);
      if (i_rst_n && rst_q && peer_rst_n && sync_in_count - mid_in_mark >= mid_in &&
          sync_out_count - mid_out_mark >= mid_out && o_sync_out_req && !i_sync_out_ack &&
          u_peer.out_queue.size() != 0) break;
    end
    peer_rst_n      <= 1'b0;
    u_peer.released = 1'b0;
    mid_req_id      = o_sync_out_id;
    mid_req_peer    = o_sync_out_peer;
    mid_received    = u_peer.received - peer_received_mark;
    mid_queued      = u_peer.out_queue.size();
    mid_state       = 2;
    $display("NOTE peer reset at cycle %0d: %0d signals out and %0d in before it, request on ID %0d waiting, %0d signals queued in the peer",
             cycle, sync_out_count - mid_out_mark, sync_in_count - mid_in_mark, o_sync_out_id, mid_queued);
    repeat (mid_length) begin
      @(posedge i_clk);
      if (o_sync_out_req !== 1'b1 || o_sync_out_id !== mid_req_id || o_sync_out_peer !== mid_req_peer) begin
        fail("the outbound sync request changed while the peer was in reset");
      end
    end
    peer_rst_n <= 1'b1;
    mid_state  = 3;
  endtask

  // The host's recovery from the peer reset (Cupar-NPU Interface
  // Specification, section 5.4): the counters keep what arrived, the queue
  // drains into the restarted peer, the waiting job is aborted, both sides
  // zero their counters and the job is posted again.
  task automatic peer_recover();
    logic [31:0] data;
    int unsigned waited;
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      reg_expect(REG_SYNC_COUNT + 12'(4 * i), '1, 32'(sync_in_by_id[i] - sync_in_base[i]),
                 "counter after the peer reset, against the signals taken at the port");
    end
    reg_expect(REG_STATUS, 32'h4, 32'h4, "job running after the peer reset");
    waited = 0;
    do begin
      reg_read(REG_STATUS, data);
      waited++;
    end while (!data[3] && waited < 500);
    if (!data[3]) fail("outbound queue not empty 500 reads after the peer left reset");
    if (u_peer.count[mid_req_id] == 0) fail("the request held across the peer reset was not taken after it");
    $display("NOTE peer took %0d signals before its reset and %0d after it",
             mid_received, u_peer.received - peer_received_mark - mid_received);

    reg_write(REG_CONTROL, 32'h1);
    waited = 0;
    do begin
      reg_read(REG_STATUS, data);
      waited++;
    end while (data[2] && waited < 500);
    if (data[2]) fail("the waiting job did not end after the host abort");
    reg_expect(REG_STATUS, 32'h8, 32'h8, "outbound queue empty after the abort");

    for (int i = 0; i < NUM_SYNC_IDS; i++) reg_write(REG_SYNC_COUNT + 12'(4 * i), 32'h0);
    u_peer.clear_counts();
    u_peer.release_hold();
    ring_tail[0] = mid_tail;
    reg_write(ring_reg(0, RING_TAIL), 32'(mid_tail));
    mid_state = 4;
  endtask

  // One step of the host's sync activity, between the polls of wait_done
  task automatic sync_poll();
    logic [31:0] data;
    int          id;
    if (mid_state == 3) peer_recover();
    // Host abort once the peer has the job's signal, then the late signal
    case (abort_state)
      1: if (u_peer.received - peer_received_mark >= abort_signals) begin
        abort_mark  = cycle;
        abort_state = 2;
      end
      2: if (cycle >= abort_mark + abort_delay) begin
        reg_expect(REG_STATUS, 32'h4, 32'h4, "job running at the host abort");
        reg_write(REG_CONTROL, 32'h1);
        abort_mark  = cycle;
        abort_state = 3;
      end
      3: if (cycle >= abort_mark + 400) begin
        u_peer.release_hold();
        abort_state = 4;
      end
      default: ;
    endcase

    // Counter traffic: a free counter is written and read back, and one in
    // use never holds more signals than the peer has sent on it
    if (apb_sync_ids.size() != 0) begin
      id = apb_sync_ids[apb_sync_next % apb_sync_ids.size()];
      apb_sync_value[id] = 8'($urandom);
      reg_write(REG_SYNC_COUNT + 12'(4 * id), 32'(apb_sync_value[id]));
      reg_expect(REG_SYNC_COUNT + 12'(4 * id), '1, 32'(apb_sync_value[id]), "free counter");
      id = int'(apb_sync_next % 8);
      reg_read(REG_SYNC_COUNT + 12'(4 * id), data);
      if (data > 32'd1) fail($sformatf("counter %0d holds %0d signals", id, data));
      apb_sync_next++;
      apb_sync_accesses++;
    end
  endtask

  task automatic check_sync();
    logic [31:0] data;
    if (!sync_case) return;
    if (!u_peer.done()) fail($sformatf("peer program stopped at step %0d", u_peer.pc));
    if (u_peer.received - peer_received_mark != sync_signals) begin
      fail($sformatf("peer received %0d signals, expected %0d", u_peer.received - peer_received_mark,
                     sync_signals));
    end
    if (peer_reset_start >= 0 && u_peer.held_in_reset == 0) begin
      fail("no signal was requested while the peer was in reset");
    end
    if (abort_signals >= 0 && abort_state != 4) fail("host abort not made");
    if (mid_case && mid_state != 4) fail("peer reset in mid-traffic not made");
    if (apb_sync_ids.size() != 0 && apb_sync_accesses == 0) fail("no counter access during the run");
    reg_expect(REG_STATUS, 32'h8, 32'h8, "outbound queue empty at the end");
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      bit written;
      written = 1'b0;
      foreach (apb_sync_ids[k]) written |= apb_sync_ids[k] == i;
      reg_expect(REG_SYNC_COUNT + 12'(4 * i), '1, written ? 32'(apb_sync_value[i]) : 32'h0,
                 "counter at the end");
      if (written) reg_write(REG_SYNC_COUNT + 12'(4 * i), 32'h0);
    end
    $display("NOTE sync: %0d signals out, %0d in, %0d counter accesses",
             u_peer.received - peer_received_mark, u_peer.sent - peer_sent_mark, apb_sync_accesses);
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

  // First cycle out of reset: a doorbell, read back with the ID. The ring is
  // still disabled, so nothing runs and every activity counter stays zero.
  task automatic first_cycle_doorbell();
    int              ring;
    longint unsigned value;
    ring = 0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) if (ring_used[r]) ring = r;
    reg_write(ring_reg(ring, RING_TAIL), 32'(ring_tail[ring]));
    reg_expect(ring_reg(ring, RING_TAIL), 32'hFFFF, 32'(ring_tail[ring]), "doorbell in the first cycle");
    reg_expect(REG_ID, '1, ID_VALUE, "ID after the doorbell");
    reg_expect(REG_IRQ_ENABLE, '1, 32'h0, "write held across the reset");
    for (int e = 0; e < NUM_ENGINES; e++) begin
      read_counter(e, 1'b0, value);
      if (value != 0) fail($sformatf("engine %0d busy %0d after a reset with no work", e, value));
      read_counter(e, 1'b1, value);
      if (value != 0) fail($sformatf("engine %0d stalled %0d after a reset with no work", e, value));
    end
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
    bit              first_doorbell;

    // The _doorbell variants ring the doorbell in the first cycle after the reset
    first_doorbell = test_mode == "reset_mid_doorbell" || test_mode == "quiesce_reset_doorbell";
    if (first_doorbell) test_mode = test_mode.substr(0, test_mode.len() - 10);

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_top: +case=DIR missing");
    case (test_mode)
      "normal", "random_init": memory_mode = "simple";
      "fixed": memory_mode = "fixed";
      "backpressure", "reset_mid", "quiesce_reset", "quiesce", "reset_short": memory_mode = "random";
      "interleave": memory_mode = "interleave";
      "reset_idle", "quiesce_idle": memory_mode = "simple";
      default: $fatal(1, "tb_top: unknown mode %s", test_mode);
    endcase
    read_cfg();
    if (test_mode == "normal" && case_memory != "") memory_mode = case_memory;
    void'($value$plusargs("axi=%s", memory_mode));
    u_mem.set_mode(memory_mode);
    if (test_mode == "reset_short") begin
      // Requests wait for their ready most cycles, as in the port trace of
      // the fault; a plusarg still takes precedence
      u_mem.ar_ready_pct = 30;
      u_mem.aw_ready_pct = 30;
      u_mem.w_ready_pct  = 30;
      u_mem.apply_plusargs();
      $display("NOTE memory ready for the short resets: %0d/%0d/%0d%%", u_mem.ar_ready_pct,
               u_mem.aw_ready_pct, u_mem.w_ready_pct);
    end
    if (case_rd_latency >= 0) u_mem.set_read_latency(case_rd_latency);
    $display("NOTE case %s mode %s memory %s", case_name, test_mode, memory_mode);

    apply_reset(1'b1, 1'b1, RESET_CYCLES);
    if (test_mode == "reset_short") begin
      fork
        short_record();
      join_none
    end
    run_checked(cycles);
    short_recording = 1'b0;
    if (test_mode == "fixed" || perf_case) report_perf(cycles);

    if (test_mode == "interleave") check_interleave();

    if (test_mode == "reset_short") begin
      run_reset_short(cycles, cycles);
    end else if (test_mode == "reset_mid") begin
      doorbell_cycle = 0;
      apply_reset(1'b1, 1'b1, RESET_CYCLES);
      run_until_midpoint(cycles, stopped_at);
      $display("NOTE reset %0d cycles after the doorbell", stopped_at);
      disable fork;
      watchdog_on = 1'b0;
      reset_with_access(1'b1);
      if (first_doorbell) first_cycle_doorbell();
      else first_cycle_access();
      check_reset_signal();
      run_checked(cycles);
    end else if (test_mode == "reset_idle") begin
      repeat (20) @(posedge i_clk);
      reset_with_access(1'b1);
      first_cycle_doorbell();
      run_checked(cycles);
    end else if (test_mode == "quiesce_idle") begin
      repeat (20) @(posedge i_clk);
      i_stop_req <= 1'b1;
      waited = 0;
      while (o_idle_ack !== 1'b1) begin
        @(posedge i_clk);
        waited++;
        if (waited > 100) $fatal(1, "tb_top: no idle acknowledge within 100 cycles of an idle design");
      end
      repeat (20) begin
        @(posedge i_clk);
        if (o_idle_ack !== 1'b1) fail("idle acknowledge dropped while stopped");
      end
      $display("NOTE idle acknowledged %0d cycles after the stop of an idle design", waited);
      reset_with_access(1'b0);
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
        if (first_doorbell) first_cycle_doorbell();
        else first_cycle_access();
        check_reset_signal();
        run_checked(cycles);
      end
    end
    finish_test(case_name, cycles);
  endtask

  // The memory model and the port monitor count the same interleaved beats.
  // Only a case that declares interleave_none may end without one, and it
  // then tests the mid-burst error responses alone.
  task automatic check_interleave();
    $display("NOTE interleave case=%s interleaved=%0d shared=%0d port_interleaved=%0d port_error_interleaved=%0d mid_error_bursts=%0d",
             case_name, u_mem.interleaved_beats(), u_mem.shared_beats(), r_mixed_beats,
             r_mixed_errors, u_mem.mid_error_bursts());
    if (r_mixed_beats != longint'(u_mem.interleaved_beats())) begin
      fail($sformatf("%0d interleaved R beats at the ports, %0d counted by the memory", r_mixed_beats,
                     u_mem.interleaved_beats()));
    end
    if (interleave_none) begin
      $display("NOTE the case declares no two IDs with read data ready together");
    end else if (u_mem.interleaved_beats() == 0) begin
      fail($sformatf("no R beat was interleaved (%0d sent while another ID had data ready)",
                     u_mem.shared_beats()));
    end
    if (interleave_error && (r_mixed_errors == 0 || u_mem.mid_error_bursts() == 0)) begin
      fail($sformatf("%0d error beats while another ID's burst was open, %0d error bursts with OKAY beats first",
                     r_mixed_errors, u_mem.mid_error_bursts()));
    end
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
    if (perf_case) check_perf(cycles, beats);
  endtask

  // MAC utilization is the work in streamed-row cycles over the cycles of
  // every core from the doorbell to completion. Read-bus occupancy is the R
  // beats over the same cycles.
  task automatic check_perf(input longint unsigned cycles, input longint unsigned beats);
    real utilization;
    real occupancy;
    if (cycles == 0) begin
      fail("no cycles counted for the performance figures");
      return;
    end
    if (perf_mac_rows != 0) begin
      utilization = real'(perf_mac_rows) / (real'(NUM_CORES) * real'(cycles));
      $display("PERF case=%s mac_utilization=%.4f target=%.2f mac_rows=%0d cores=%0d cycles=%0d",
               case_name, utilization, perf_mac_target, perf_mac_rows, NUM_CORES, cycles);
      if (utilization < perf_mac_target) begin
        fail($sformatf("MAC utilization %.4f below the target %.2f", utilization, perf_mac_target));
      end
    end
    if (perf_bus_target > 0.0) begin
      occupancy = real'(beats) / real'(cycles);
      $display("PERF case=%s read_bus_occupancy=%.4f target=%.2f r_beats=%0d cycles=%0d",
               case_name, occupancy, perf_bus_target, beats, cycles);
      if (occupancy < perf_bus_target) begin
        fail($sformatf("read-bus occupancy %.4f below the target %.2f", occupancy, perf_bus_target));
      end
    end
  endtask
