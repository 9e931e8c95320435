// ============================================================================
// tb_abort.svh  Error log, host abort, ring state and counter checks
// ============================================================================

  // ==========================================================================
  // Case lines
  // ==========================================================================
  typedef struct packed {
    int cause;
    int ring;
    int index_lo;
    int index_hi;
    int resp;
    bit addr_fault;
    bit addr_exact;
    logic [39:0] addr;
  } err_entry_t;

  err_entry_t      err_entries [$];
  int              err_entry_slot [$];

  string           abort_event = "";
  longint unsigned abort_count = 0;
  longint unsigned abort_wait = 0;
  int              host_abort_state = 0;
  longint unsigned host_abort_mark = 0;
  longint unsigned host_abort_cycle = 0;

  int              ring_end_ring [$];
  logic [15:0]     ring_end_fetch [$];
  bit              ring_end_enable [$];

  int              running_at_error = -1;
  bit              running_at_error_seen = 1'b0;

  bit              id_check = 1'b0;
  longint unsigned probe_beats = 0;
  int unsigned     probe_engines [$];
  bit              probe_done = 1'b0;
  longint unsigned probe_cycle = 0;

  bit              cnt_case = 1'b0;
  int unsigned     cnt_zero_engines [$];
  int unsigned     cnt_min_engine [$];
  bit              cnt_min_stall [$];
  longint unsigned cnt_min_value [$];
  int unsigned     cnt_rate_engine [$];
  longint unsigned cnt_rate_values [$];
  real             cnt_rate_low [$];
  real             cnt_rate_high [$];

  // A fetch error in a job: the job's pointers, the retry tail, the failing
  // slot's bytes and the data of the job before and after that slot
  int              ff_ring = -1;
  logic [15:0]     ff_start = '0;
  logic [15:0]     ff_end = '0;
  logic [15:0]     ff_tail = '0;
  logic [39:0]     ff_fault_lo = '0;
  logic [39:0]     ff_fault_hi = '0;
  logic [39:0]     ff_data_lo = '0;
  logic [39:0]     ff_data_hi = '0;
  logic [39:0]     ff_late_lo = '0;
  logic [39:0]     ff_late_hi = '0;
  logic [31:0]     ff_jobs_before = '0;
  bit              ff_watch = 1'b0;
  bit              ff_logged = 1'b0;
  int unsigned     ff_data_bursts = 0;
  int unsigned     ff_late_bursts = 0;

  // Counter snapshots taken while the job runs
  longint unsigned snap_cycle = 0;
  longint unsigned snap_value = 0;
  bit              snap_valid = 1'b0;
  int unsigned     snap_pairs = 0;

  function automatic int to_resp_or_none(input string text, input string line);
    if (text == "-") return -1;
    return int'(to_resp(text, line));
  endfunction

  // Returns 1 when the line is one of this file's
  function automatic bit abort_cfg_line(ref string fields[$], input string line);
    err_entry_t entry;
    if (fields[0] == "err_entry" && fields.size() == 8) begin
      err_entry_slot.push_back(int'(to_num(fields[1], line)));
      entry.cause      = int'(to_num(fields[2], line));
      entry.ring       = int'(to_num(fields[3], line));
      entry.index_lo   = int'(to_num(fields[4], line));
      entry.index_hi   = int'(to_num(fields[5], line));
      entry.resp       = to_resp_or_none(fields[6], line);
      // The address is checked against the failed bursts, taken as given, or not at all
      entry.addr_fault = (fields[7] == "fault");
      entry.addr_exact = !entry.addr_fault && fields[7] != "-";
      entry.addr       = entry.addr_exact ? 40'(to_num(fields[7], line)) : '0;
      err_entries.push_back(entry);
      return 1'b1;
    end
    if (fields[0] == "abort_after" && fields.size() == 4) begin
      abort_event = fields[1];
      if (abort_event != "r" && abort_event != "ar" && abort_event != "aw" &&
          abort_event != "b" && abort_event != "cycles") begin
        $fatal(1, "tb_top: bad abort event in: %s", line);
      end
      abort_count = to_num(fields[2], line);
      abort_wait  = to_num(fields[3], line);
      return 1'b1;
    end
    if (fields[0] == "ring_end" && fields.size() == 4) begin
      ring_end_ring.push_back(int'(to_num(fields[1], line)));
      ring_end_fetch.push_back(16'(to_num(fields[2], line)));
      ring_end_enable.push_back(to_num(fields[3], line) != 0);
      return 1'b1;
    end
    if (fields[0] == "running_at_error" && fields.size() == 2) begin
      running_at_error = int'(to_num(fields[1], line));
      return 1'b1;
    end
    if (fields[0] == "id_reset_at_abort" && fields.size() == 1) begin
      id_check = 1'b1;
      return 1'b1;
    end
    if (fields[0] == "busy_probe" && fields.size() >= 3) begin
      probe_beats = to_num(fields[1], line);
      for (int i = 2; i < fields.size(); i++) probe_engines.push_back(int'(to_num(fields[i], line)));
      return 1'b1;
    end
    if (fields[0] == "fetch_fault" && fields.size() == 6) begin
      ff_ring     = int'(to_num(fields[1], line));
      ff_start    = 16'(to_num(fields[2], line));
      ff_end      = 16'(to_num(fields[3], line));
      ff_fault_lo = 40'(to_num(fields[4], line));
      ff_fault_hi = 40'(to_num(fields[5], line));
      return 1'b1;
    end
    if (fields[0] == "fetch_retry" && fields.size() == 2) begin
      ff_tail = 16'(to_num(fields[1], line));
      return 1'b1;
    end
    if (fields[0] == "fetch_data" && fields.size() == 3) begin
      ff_data_lo = 40'(to_num(fields[1], line));
      ff_data_hi = 40'(to_num(fields[2], line));
      return 1'b1;
    end
    if (fields[0] == "fetch_late" && fields.size() == 3) begin
      ff_late_lo = 40'(to_num(fields[1], line));
      ff_late_hi = 40'(to_num(fields[2], line));
      return 1'b1;
    end
    if (fields[0] == "counters" && fields.size() == 1) begin
      cnt_case = 1'b1;
      return 1'b1;
    end
    if (fields[0] == "cnt_zero" && fields.size() >= 2) begin
      for (int i = 1; i < fields.size(); i++) cnt_zero_engines.push_back(int'(to_num(fields[i], line)));
      return 1'b1;
    end
    if ((fields[0] == "cnt_busy_min" || fields[0] == "cnt_stall_min") && fields.size() == 3) begin
      cnt_min_engine.push_back(int'(to_num(fields[1], line)));
      cnt_min_stall.push_back(fields[0] == "cnt_stall_min");
      cnt_min_value.push_back(to_num(fields[2], line));
      return 1'b1;
    end
    if (fields[0] == "cnt_rate" && fields.size() == 5) begin
      real low;
      real high;
      if ($sscanf(fields[3], "%f", low) != 1 || $sscanf(fields[4], "%f", high) != 1) begin
        $fatal(1, "tb_top: bad rate bounds in: %s", line);
      end
      cnt_rate_engine.push_back(int'(to_num(fields[1], line)));
      cnt_rate_values.push_back(to_num(fields[2], line));
      cnt_rate_low.push_back(low);
      cnt_rate_high.push_back(high);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Port activity since the last reset
  // ==========================================================================
  // A read burst is a command fetch when its address lies in a ring in use;
  // every other burst is DMA data.
  longint unsigned port_first_ar = 0;
  longint unsigned port_last_resp = 0;
  bit              port_seen_ar = 1'b0;
  longint unsigned dma_open_cycles = 0;
  longint unsigned dma_wait_cycles = 0;
  longint unsigned reset_release = 0;
  int              dma_rd_open = 0;
  int              dma_wr_open = 0;
  bit              rd_is_data [4][$];

  function automatic bit is_fetch(input logic [39:0] addr);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_used[r] && addr >= ring_base[r] && addr < ring_base[r] + 40'(64 << ring_log2[r])) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    bit ar_fire, aw_fire, r_done, b_fire, data_ar, data_r;
    if (!i_rst_n) begin
      port_seen_ar    = 1'b0;
      port_first_ar   = 0;
      port_last_resp  = 0;
      dma_open_cycles = 0;
      dma_wait_cycles = 0;
      reset_release   = cycle + 1;
    end
    if (!mem_rst_n) begin
      dma_rd_open = 0;
      dma_wr_open = 0;
      for (int i = 0; i < 4; i++) rd_is_data[i].delete();
    end
    ar_fire = o_axi_arvalid && i_axi_arready;
    aw_fire = o_axi_awvalid && i_axi_awready;
    r_done  = i_axi_rvalid && o_axi_rready && i_axi_rlast;
    b_fire  = i_axi_bvalid && o_axi_bready;
    data_ar = ar_fire && !is_fetch(o_axi_araddr);
    data_r  = 1'b0;
    if (r_done && rd_is_data[i_axi_rid].size() != 0) data_r = rd_is_data[i_axi_rid][0];
    if (i_rst_n) begin
      if (ar_fire && !port_seen_ar) begin
        port_seen_ar  = 1'b1;
        port_first_ar = cycle;
      end
      if ((i_axi_rvalid && o_axi_rready) || b_fire) port_last_resp = cycle;
      if (dma_rd_open > 0 || dma_wr_open > 0 || data_ar || aw_fire) dma_open_cycles++;
      if ((o_axi_arvalid && !i_axi_arready && !is_fetch(o_axi_araddr)) ||
          (o_axi_awvalid && !i_axi_awready) || (o_axi_wvalid && !i_axi_wready)) begin
        dma_wait_cycles++;
      end
    end
    if (ar_fire) rd_is_data[o_axi_arid].push_back(data_ar);
    if (r_done && rd_is_data[i_axi_rid].size() != 0) void'(rd_is_data[i_axi_rid].pop_front());
    dma_rd_open += (data_ar ? 1 : 0) - (data_r ? 1 : 0);
    dma_wr_open += (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
  end

  // Cycles from the first error response or the host abort to the interrupt
  longint unsigned error_seen_cycle = 0;
  longint unsigned irq_rise_cycle = 0;

  always @(posedge i_clk) begin
    if (doorbell_cycle != 0 && error_seen_cycle == 0 &&
        ((i_axi_rvalid && o_axi_rready && i_axi_rresp[1]) || (i_axi_bvalid && o_axi_bready && i_axi_bresp[1]))) begin
      error_seen_cycle = cycle;
    end
    if (error_seen_cycle != 0 && irq_rise_cycle == 0 && o_irq) irq_rise_cycle = cycle;
  end

  // ID of the first data burst after the reset and after the aborted job.
  // The abort returns the ID rotation to its reset value, so they match.
  int first_id_reset = -1;
  int first_id_abort = -1;
  int last_id_before = -1;

  always @(posedge i_clk) begin
    if (!i_rst_n) first_id_reset = -1;
    else if (o_axi_arvalid && i_axi_arready && !is_fetch(o_axi_araddr)) begin
      if (first_id_reset < 0) first_id_reset = int'(o_axi_arid);
      if (irq_rise_cycle != 0 && first_id_abort < 0) first_id_abort = int'(o_axi_arid);
      if (irq_rise_cycle == 0) last_id_before = int'(o_axi_arid);
    end
  end

  // Bursts on the failing job's data until the host retries it
  function automatic bit burst_touches(input logic [39:0] addr, input logic [7:0] len,
                                       input logic [39:0] lo, input logic [39:0] hi);
    logic [39:0] first;
    logic [39:0] last;
    first = addr & ~40'(AXI_DATA_W / 8 - 1);
    last  = first + 40'((int'(len) + 1) * (AXI_DATA_W / 8) - 1);
    return first <= hi && last >= lo;
  endfunction

  always @(posedge i_clk) begin
    if (ff_watch && i_rst_n) begin
      if (o_axi_arvalid && i_axi_arready) begin
        if (burst_touches(o_axi_araddr, o_axi_arlen, ff_data_lo, ff_data_hi)) ff_data_bursts++;
        if (burst_touches(o_axi_araddr, o_axi_arlen, ff_late_lo, ff_late_hi)) ff_late_bursts++;
      end
      if (o_axi_awvalid && i_axi_awready) begin
        if (burst_touches(o_axi_awaddr, o_axi_awlen, ff_data_lo, ff_data_hi)) ff_data_bursts++;
        if (burst_touches(o_axi_awaddr, o_axi_awlen, ff_late_lo, ff_late_hi)) ff_late_bursts++;
      end
    end
  end

  // ==========================================================================
  // Host activity between polls
  // ==========================================================================
  function automatic longint unsigned abort_events();
    case (abort_event)
      "r":  return r_beats - mark.r_beats;
      "ar": return ar_bursts - mark.ar_bursts;
      "aw": return aw_bursts - mark.aw_bursts;
      "b":  return b_count - mark.b_count;
      default: return cycle - doorbell_cycle;
    endcase
  endfunction

  task automatic abort_start();
    host_abort_state = (abort_event != "") ? 1 : 0;
    snap_valid = 1'b0;
    running_at_error_seen = 1'b0;
    error_seen_cycle = 0;
    irq_rise_cycle = 0;
    first_id_abort = -1;
    probe_done = 1'b0;
    u_mem.clear_error_log();
    if (ff_ring >= 0) begin
      // The ring line posts the failing job alone and counts the jobs ahead of it
      ff_jobs_before = ring_jobs[ff_ring];
      ff_data_bursts = 0;
      ff_late_bursts = 0;
      ff_logged      = 1'b0;
      ff_watch       = 1'b1;
      u_mem.set_error_range(ff_fault_lo, ff_fault_hi, 2'b10);
    end
  endtask

  // Section 7 allows two outcomes, told apart by the fetch pointer. A job
  // whose JOB had reached issue is aborted and the pointer moves to its end.
  // A job that had not started is dropped and the pointer stays at its JOB.
  // Either way the ring is disabled and the commands from the failed slot
  // on never run. The host then enables the ring and posts a copy of the job,
  // so both outcomes end with the same memory.
  task automatic fetch_recover();
    logic [31:0] fetch;
    bit          dropped;
    string       outcome;
    reg_read(ring_reg(ff_ring, RING_FETCH), fetch);
    dropped = fetch[15:0] == ff_start;
    if (dropped) outcome = "dropped before its start";
    else outcome = "aborted after its start";
    $display("NOTE fetch error: job %s, fetch pointer %0d (job %0d to %0d), %0d bursts on its data, %0d on the commands from the failed slot",
             outcome, fetch[15:0], ff_start, ff_end, ff_data_bursts, ff_late_bursts);
    if (fetch[15:0] != ff_start && fetch[15:0] != ff_end) begin
      fail($sformatf("fetch pointer %0d after the fetch error, neither the job's start %0d nor its end %0d",
                     fetch[15:0], ff_start, ff_end));
    end
    reg_expect(ring_reg(ff_ring, RING_ENABLE), 32'h1, 32'h0, "ring disabled by the fetch error");
    reg_expect(ring_reg(ff_ring, RING_JOBS), '1, ff_jobs_before, "jobs after the fetch error");
    reg_expect(REG_STATUS, 32'h5, 32'h0, "NPU idle after the fetch error");
    reg_expect(REG_IRQ_STATUS, 32'h1, 32'h1, "error interrupt after the fetch error");
    reg_expect(REG_ERR_CAUSE, 32'h3F, 32'(2 | (ff_ring << 4)), "cause and ring of the fetch error");
    if (ff_late_bursts != 0) fail("a command at or after the failed slot moved data");
    if (dropped && ff_data_bursts != 0) fail("the job was dropped, but its commands moved data");
    ff_watch = 1'b0;

    u_mem.clear_error_range();
    ring_jobs[ff_ring] = ff_jobs_before + (dropped ? 32'd2 : 32'd1);
    ring_tail[ff_ring] = ff_tail;
    reg_write(ring_reg(ff_ring, RING_ENABLE), 32'h1);
    reg_write(ring_reg(ff_ring, RING_TAIL), 32'(ff_tail));
  endtask

  task automatic abort_poll();
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] high;
    logic [31:0] low;
    longint unsigned value;
    longint unsigned at;
    case (host_abort_state)
      1: if (doorbell_cycle != 0 && abort_events() >= abort_count) begin
        host_abort_mark  = cycle;
        host_abort_state = 2;
      end
      2: if (cycle >= host_abort_mark + abort_wait) begin
        reg_expect(REG_STATUS, 32'h4, 32'h4, "job running at the host abort");
        if (error_seen_cycle == 0) error_seen_cycle = cycle;
        reg_write(REG_CONTROL, 32'h1);
        host_abort_cycle = cycle;
        host_abort_state = 3;
      end
      default: ;
    endcase

    // Engines that must be busy just before an error: each busy counter
    // advances between two reads
    if (probe_engines.size() != 0 && !probe_done && doorbell_cycle != 0 &&
        r_beats - mark.r_beats >= probe_beats) begin
      probe_done  = 1'b1;
      probe_cycle = cycle;
      foreach (probe_engines[i]) begin
        reg_read(REG_BUSY + 12'(16 * probe_engines[i]), low);
        reg_read(REG_BUSY + 12'(16 * probe_engines[i]), data);
        if (data == low) fail($sformatf("engine %0d not busy at the probe before the error", probe_engines[i]));
      end
      if (error_seen_cycle != 0) fail("the error came before the busy probe");
    end

    // The error belongs to the failing job, which cannot start before the
    // jobs ahead of it have ended
    if (ff_ring >= 0 && ff_watch && !ff_logged) begin
      reg_read(REG_ERR_STATUS, data);
      if (data[2:0] != 3'd0) begin
        ff_logged = 1'b1;
        reg_read(ring_reg(ff_ring, RING_JOBS), data);
        if (data < ff_jobs_before) begin
          fail($sformatf("fetch error logged after %0d jobs, before the %0d ahead of its job had ended",
                         data, ff_jobs_before));
        end
      end
    end

    if (running_at_error >= 0 && !running_at_error_seen) begin
      reg_read(REG_ERR_STATUS, data);
      if (data[2:0] != 3'd0) begin
        running_at_error_seen = 1'b1;
        reg_read(ring_reg(running_at_error, RING_JOBS), data);
        if (data >= ring_jobs[running_at_error]) begin
          fail($sformatf("ring %0d had completed its jobs when the first error was logged",
                         running_at_error));
        end
      end
    end

    // The command processor is busy in every cycle of a running job, so two
    // snapshots taken while it runs differ by exactly the cycles between them.
    // Each LO read keeps the high half, which the HI read must return.
    if (cnt_case) begin
      reg_read(REG_STATUS, status);
      reg_read(REG_BUSY, low);
      at = cycle;
      reg_read(REG_BUSY + 12'h4, high);
      reg_read(REG_STATUS, data);
      if (high[31:16] != 16'h0) fail($sformatf("BUSY_0_HI 0x%08h has bits above 47 set", high));
      value = {16'h0, high[15:0], low};
      if (snap_valid && data[2]) begin
        if (value - snap_value != at - snap_cycle) begin
          fail($sformatf("BUSY_0 advanced by %0d in %0d cycles of a running job",
                         value - snap_value, at - snap_cycle));
        end
        snap_pairs++;
      end
      snap_valid = status[2];
      snap_value = value;
      snap_cycle = at;
    end
  endtask

  // ==========================================================================
  // Checks at the end of a run
  // ==========================================================================
  task automatic check_abort();
    logic [31:0] cause;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    logic [39:0] addr;
    logic [31:0] data;
    err_entry_t  entry;
    int          slot;

    if (abort_event != "" && host_abort_state != 3) fail("host abort not made");
    if (error_seen_cycle != 0) begin
      $display("NOTE interrupt %0d cycles after the first error response or host abort",
               irq_rise_cycle - error_seen_cycle);
    end

    foreach (err_entries[i]) begin
      entry = err_entries[i];
      slot  = err_entry_slot[i];
      reg_read(REG_ERR_CAUSE + 12'(16 * slot), cause);
      reg_read(REG_ERR_ADDR_LO + 12'(16 * slot), addr_lo);
      reg_read(REG_ERR_ADDR_HI + 12'(16 * slot), addr_hi);
      addr = {addr_hi[7:0], addr_lo};
      $display("NOTE error entry %0d: cause %0d ring %0d index %0d address 0x%010h response %0d ID %0d",
               slot, cause[3:0], cause[5:4], cause[31:16], addr, addr_hi[9:8], addr_hi[13:12]);
      if (int'(cause[3:0]) != entry.cause) fail($sformatf("error entry %0d: cause %0d, expected %0d",
                                                         slot, cause[3:0], entry.cause));
      if (int'(cause[5:4]) != entry.ring) fail($sformatf("error entry %0d: ring %0d, expected %0d",
                                                        slot, cause[5:4], entry.ring));
      if (int'(cause[31:16]) < entry.index_lo || int'(cause[31:16]) > entry.index_hi) begin
        fail($sformatf("error entry %0d: command index %0d, expected %0d to %0d", slot,
                       cause[31:16], entry.index_lo, entry.index_hi));
      end
      if (entry.resp >= 0 && int'(addr_hi[9:8]) != entry.resp) begin
        fail($sformatf("error entry %0d: response %0d, expected %0d", slot, addr_hi[9:8], entry.resp));
      end
      if (entry.addr_fault && !u_mem.error_burst_holds(addr, int'(addr_hi[13:12]))) begin
        fail($sformatf("error entry %0d: address 0x%010h and ID %0d match no burst answered with an error",
                       slot, addr, addr_hi[13:12]));
      end
      if (entry.addr_exact && addr != entry.addr) begin
        fail($sformatf("error entry %0d: address 0x%010h, expected 0x%010h", slot, addr, entry.addr));
      end
    end

    foreach (ring_end_ring[i]) begin
      reg_expect(ring_reg(ring_end_ring[i], RING_FETCH), 32'hFFFF, 32'(ring_end_fetch[i]),
                 "fetch pointer at the end");
      reg_expect(ring_reg(ring_end_ring[i], RING_ENABLE), 32'h1, 32'(ring_end_enable[i]),
                 "ring enable at the end");
    end

    if (running_at_error >= 0 && !running_at_error_seen) fail("the error log was never seen filling");

    if (probe_engines.size() != 0) begin
      if (!probe_done) fail("busy probe not made");
      else $display("NOTE busy probe %0d cycles before the first error response", error_seen_cycle - probe_cycle);
    end

    if (id_check) begin
      $display("NOTE first data AR ID %0d after the reset, %0d after the aborted job, whose last was %0d",
               first_id_reset, first_id_abort, last_id_before);
      if (first_id_abort < 0 || first_id_abort != first_id_reset) begin
        fail($sformatf("first data AR ID %0d after the aborted job, %0d after the reset", first_id_abort,
                       first_id_reset));
      end
    end

    if (cnt_case) check_counters();
  endtask

  task automatic read_counter(input int unsigned engine, input bit stall, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    logic [11:0] addr;
    addr = REG_BUSY + 12'(16 * engine) + (stall ? 12'h8 : 12'h0);
    reg_read(addr, low);
    reg_read(addr + 12'h4, high);
    if (high[31:16] != 16'h0) fail($sformatf("counter register 0x%03h has bits above 47 set", addr + 12'h4));
    value = {16'h0, high[15:0], low};
  endtask

  // Bounds from the counter definitions and the traffic seen at the ports
  task automatic check_counters();
    longint unsigned busy [NUM_ENGINES];
    longint unsigned stall [NUM_ENGINES];
    longint unsigned since_reset;
    longint unsigned span;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      read_counter(e, 1'b0, busy[e]);
      read_counter(e, 1'b1, stall[e]);
    end
    since_reset = cycle - reset_release;
    span = port_last_resp - port_first_ar + 1;
    $display("NOTE counters: busy %p stall %p", busy, stall);
    $display("NOTE ports: fetch-to-last-response %0d, DMA transfer open %0d, DMA ready waits %0d, %0d cycles since reset, %0d snapshot pairs",
             span, dma_open_cycles, dma_wait_cycles, since_reset, snap_pairs);

    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (busy[e] > since_reset) fail($sformatf("engine %0d busy %0d in %0d cycles since reset", e, busy[e], since_reset));
      if (stall[e] > busy[e]) fail($sformatf("engine %0d stalled %0d cycles, busy only %0d", e, stall[e], busy[e]));
    end
    foreach (cnt_zero_engines[i]) begin
      if (busy[cnt_zero_engines[i]] != 0 || stall[cnt_zero_engines[i]] != 0) begin
        fail($sformatf("engine %0d has no work but reads busy %0d stall %0d", cnt_zero_engines[i],
                       busy[cnt_zero_engines[i]], stall[cnt_zero_engines[i]]));
      end
    end
    foreach (cnt_min_engine[i]) begin
      if ((cnt_min_stall[i] ? stall[cnt_min_engine[i]] : busy[cnt_min_engine[i]]) < cnt_min_value[i]) begin
        fail($sformatf("engine %0d %s %0d, below the %0d the program needs", cnt_min_engine[i],
                       cnt_min_stall[i] ? "stall" : "busy",
                       cnt_min_stall[i] ? stall[cnt_min_engine[i]] : busy[cnt_min_engine[i]],
                       cnt_min_value[i]));
      end
    end

    // Values a cycle of an engine over its busy cycles
    foreach (cnt_rate_engine[i]) begin
      real rate;
      rate = busy[cnt_rate_engine[i]] == 0 ? 0.0 : real'(cnt_rate_values[i]) / real'(busy[cnt_rate_engine[i]]);
      $display("NOTE rate engine %0d: %0d values in %0d busy cycles, %.3f a cycle, bounds %.2f to %.2f",
               cnt_rate_engine[i], cnt_rate_values[i], busy[cnt_rate_engine[i]], rate,
               cnt_rate_low[i], cnt_rate_high[i]);
      if (rate < cnt_rate_low[i] || rate > cnt_rate_high[i]) begin
        fail($sformatf("engine %0d ran %.3f values a cycle, outside %.2f to %.2f", cnt_rate_engine[i],
                       rate, cnt_rate_low[i], cnt_rate_high[i]));
      end
    end

    // The job runs from its first fetch to its last response
    if (!port_seen_ar) fail("no AR seen for the counter bounds");
    if (busy[0] < span) fail($sformatf("command processor busy %0d, the job spans %0d cycles", busy[0], span));
    if (busy[1] < dma_open_cycles) begin
      fail($sformatf("DMA busy %0d, transfers were open in %0d cycles", busy[1], dma_open_cycles));
    end
    if (stall[1] < dma_wait_cycles) begin
      fail($sformatf("DMA stalled %0d, data bursts waited for ready in %0d cycles", stall[1], dma_wait_cycles));
    end
    if (snap_pairs == 0) fail("no pair of counter snapshots was taken while the job ran");
  endtask
