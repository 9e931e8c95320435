// ============================================================================
// tb_host.svh  Host step lists and burst checks of a case
// ============================================================================

  // ==========================================================================
  // Case lines
  // ==========================================================================
  // Host steps, run in order after the doorbell
  string           host_op [$];
  string           host_text [$];
  logic [11:0]     host_addr [$];
  logic [39:0]     host_arg0 [$];
  logic [39:0]     host_arg1 [$];
  logic [39:0]     host_arg2 [$];

  // Beat counts and burst orders over byte ranges, from the doorbell to the end
  bit              count_write [$];
  logic [39:0]     count_lo [$];
  logic [39:0]     count_hi [$];
  int unsigned     count_want [$];
  int unsigned     count_seen [$];
  logic [39:0]     order_lo [2][$];
  logic [39:0]     order_hi [2][$];

  // Cycles between the end of the run and the final checks
  int unsigned     host_settle = 0;

  // Byte ranges in which no beat may be touched by two bursts of its kind
  bit              once_write [$];
  logic [39:0]     once_lo [$];
  logic [39:0]     once_hi [$];
  int unsigned     once_seen [2][logic [39:0]];

  // Fetch pointers sampled at every host poll: each sample lies in the
  // range, counted modulo 2^16 from its low end, and none is below the one
  // before
  int              watch_ring [$];
  logic [15:0]     watch_low [$];
  logic [15:0]     watch_high [$];
  logic [15:0]     watch_last [$];
  bit              watch_started [$];
  string           watch_trail [$];
  int unsigned     watch_samples [$];

  // Beat fault of the case, armed at the start of each run
  bit              fault_set = 1'b0;
  logic [39:0]     fault_lo = '0;
  logic [39:0]     fault_hi = '0;
  logic [1:0]      fault_resp = 2'b10;
  int unsigned     fault_count = 0;

  function automatic logic [11:0] host_reg(input string name, input string line);
    int    ring;
    string field;
    case (name)
      "ID":         return REG_ID;
      "CONFIG":     return REG_CONFIG;
      "CONTROL":    return REG_CONTROL;
      "STATUS":     return REG_STATUS;
      "IRQ_STATUS": return REG_IRQ_STATUS;
      "IRQ_ENABLE": return REG_IRQ_ENABLE;
      "ERR_STATUS": return REG_ERR_STATUS;
      default: ;
    endcase
    if (name.len() < 8 || name.substr(0, 4) != "RING_" || name[6] != 8'h5F ||
        name[5] < 8'h30 || name[5] > 8'h39) begin
      $fatal(1, "tb_top: unknown register %s in: %s", name, line);
    end
    ring = int'(name[5]) - 48;
    if (ring >= NUM_RINGS) $fatal(1, "tb_top: ring %0d not in this build: %s", ring, line);
    field = name.substr(7, name.len() - 1);
    case (field)
      "BASE_LO": return ring_reg(ring, RING_BASE_LO);
      "BASE_HI": return ring_reg(ring, RING_BASE_HI);
      "SIZE":    return ring_reg(ring, RING_SIZE);
      "TAIL":    return ring_reg(ring, RING_TAIL);
      "FETCH":   return ring_reg(ring, RING_FETCH);
      "ENABLE":  return ring_reg(ring, RING_ENABLE);
      "JOBS":    return ring_reg(ring, RING_JOBS);
      default:   $fatal(1, "tb_top: unknown register %s in: %s", name, line);
    endcase
    return '0;
  endfunction

  function automatic int host_ring(input string text, input string line);
    int ring;
    ring = int'(to_num(text, line));
    if (ring < 0 || ring >= NUM_RINGS) $fatal(1, "tb_top: ring %0d not in this build: %s", ring, line);
    return ring;
  endfunction

  function automatic bit to_kind(input string text, input string line);
    if (text == "write") return 1'b1;
    if (text != "read") $fatal(1, "tb_top: bad burst kind in: %s", line);
    return 1'b0;
  endfunction

  function automatic void host_push(input string op, input string line, input logic [11:0] addr,
                                    input logic [39:0] arg0, input logic [39:0] arg1,
                                    input logic [39:0] arg2);
    host_op.push_back(op);
    host_text.push_back(line);
    host_addr.push_back(addr);
    host_arg0.push_back(arg0);
    host_arg1.push_back(arg1);
    host_arg2.push_back(arg2);
  endfunction

  // Returns 1 when the line is one of this file's
  function automatic bit host_cfg_line(ref string fields[$], input string line);
    int    ring;
    string text;
    text = line;
    while (text.len() != 0 && (text[text.len() - 1] == 8'd10 || text[text.len() - 1] == 8'd13)) begin
      text = text.substr(0, text.len() - 2);
    end
    if (fields[0] == "ring_doorbell" && fields.size() == 3) begin
      ring = host_ring(fields[1], line);
      ring_doorbell_set[ring] = 1'b1;
      ring_doorbell[ring]     = 16'(to_num(fields[2], line));
      return 1'b1;
    end
    if (fields[0] == "ring_skip" && fields.size() == 4) begin
      skip_ring.push_back(host_ring(fields[1], line));
      skip_from.push_back(16'(to_num(fields[2], line)));
      skip_to.push_back(16'(to_num(fields[3], line)));
      return 1'b1;
    end
    if (fields[0] == "port_beats" && fields.size() == 5) begin
      count_write.push_back(to_kind(fields[1], line));
      count_lo.push_back(40'(to_num(fields[2], line)));
      count_hi.push_back(40'(to_num(fields[3], line)));
      count_want.push_back(int'(to_num(fields[4], line)));
      count_seen.push_back(0);
      return 1'b1;
    end
    if (fields[0] == "port_order" && fields.size() == 6) begin
      if (!to_kind(fields[1], line)) $fatal(1, "tb_top: only write bursts are ordered: %s", line);
      order_lo[0].push_back(40'(to_num(fields[2], line)));
      order_hi[0].push_back(40'(to_num(fields[3], line)));
      order_lo[1].push_back(40'(to_num(fields[4], line)));
      order_hi[1].push_back(40'(to_num(fields[5], line)));
      return 1'b1;
    end
    if (fields[0] == "settle" && fields.size() == 2) begin
      host_settle = int'(to_num(fields[1], line));
      return 1'b1;
    end
    if (fields[0] == "port_once" && fields.size() == 4) begin
      once_write.push_back(to_kind(fields[1], line));
      once_lo.push_back(40'(to_num(fields[2], line)));
      once_hi.push_back(40'(to_num(fields[3], line)));
      return 1'b1;
    end
    if (fields[0] == "fetch_watch" && fields.size() == 4) begin
      watch_ring.push_back(host_ring(fields[1], line));
      watch_low.push_back(16'(to_num(fields[2], line)));
      watch_high.push_back(16'(to_num(fields[3], line)));
      watch_last.push_back('0);
      watch_started.push_back(1'b0);
      watch_trail.push_back("");
      watch_samples.push_back(0);
      return 1'b1;
    end
    if (fields[0] == "read_latency_range" && fields.size() == 4) begin
      u_mem.add_read_latency(40'(to_num(fields[1], line)), 40'(to_num(fields[2], line)),
                             int'(to_num(fields[3], line)));
      return 1'b1;
    end
    if (fields[0] == "beat_fault" && fields.size() == 5) begin
      fault_set   = 1'b1;
      fault_lo    = 40'(to_num(fields[1], line));
      fault_hi    = 40'(to_num(fields[2], line));
      fault_resp  = to_resp(fields[3], line);
      fault_count = int'(to_num(fields[4], line));
      if (fault_count == 0) $fatal(1, "tb_top: a beat fault needs a count of bursts: %s", line);
      return 1'b1;
    end
    if (fields[0] != "host" || fields.size() < 2) return 1'b0;

    // Steps
    if (fields[1] == "wait_running" && fields.size() == 2) begin
      host_push("wait_running", text, '0, '0, '0, '0);
    end else if (fields[1] == "wait_fetched" && fields.size() == 5) begin
      host_push("wait_fetched", text, '0, 40'(host_ring(fields[2], line)), 40'(to_num(fields[3], line)),
                40'(to_num(fields[4], line)));
    end else if (fields[1] == "wait_burst" && fields.size() == 5) begin
      host_push("wait_burst", text, '0, 40'(to_kind(fields[2], line)), 40'(to_num(fields[3], line)),
                40'(to_num(fields[4], line)));
    end else if (fields[1] == "wait_jobs" && fields.size() == 4) begin
      host_push("wait_jobs", text, ring_reg(host_ring(fields[2], line), RING_JOBS), '0,
                40'(to_num(fields[3], line)), '0);
    end else if (fields[1] == "wait_reg" && (fields.size() == 5 || fields.size() == 6)) begin
      // Polls until the register reads the value under the mask. A limit in
      // cycles fails the step once passed, and the poll goes on.
      host_push("wait_reg", text, host_reg(fields[2], line), 40'(to_num(fields[3], line)),
                40'(to_num(fields[4], line)), (fields.size() == 6) ? 40'(to_num(fields[5], line)) : '0);
    end else if (fields[1] == "wait_cycles" && fields.size() == 3) begin
      host_push("wait_cycles", text, '0, 40'(to_num(fields[2], line)), '0, '0);
    end else if (fields[1] == "write" && (fields.size() == 4 || fields.size() == 5)) begin
      host_push("write", text, host_reg(fields[2], line), 40'(to_num(fields[3], line)),
                (fields.size() == 5) ? 40'(to_num(fields[4], line)) : 40'hF, '0);
    end else if (fields[1] == "expect" && fields.size() == 5) begin
      host_push("expect", text, host_reg(fields[2], line), 40'(to_num(fields[3], line)),
                40'(to_num(fields[4], line)), '0);
    end else begin
      $fatal(1, "tb_top: bad host step: %s", line);
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Port observation
  // ==========================================================================
  bit              host_armed = 1'b0;
  logic [39:0]     host_ar_addr [AXI_NUM_IDS][$];
  logic [2:0]      host_ar_size [AXI_NUM_IDS][$];
  int unsigned     host_ar_beat [AXI_NUM_IDS];
  longint unsigned host_beat_read [logic [39:0]];
  longint unsigned host_ar_start [logic [39:0]];
  longint unsigned host_tail_mark [NUM_RINGS];
  longint unsigned order_first [2][$];
  longint unsigned order_last [2][$];
  int unsigned     order_count [2][$];

  // Ranges that a wait_burst step watches, and whether a burst touched them
  bit              watch_write = 1'b0;
  logic [39:0]     watch_lo = '0;
  logic [39:0]     watch_hi = '0;
  bit              watch_on = 1'b0;
  bit              watch_hit = 1'b0;

  // Beats of an INCR burst that hold a byte of the range
  function automatic int unsigned beats_in(input logic [39:0] addr, input logic [7:0] len,
                                           input logic [2:0] size, input logic [39:0] lo,
                                           input logic [39:0] hi);
    int unsigned bytes;
    int unsigned count;
    logic [39:0] beat;
    bytes = 1 << size;
    count = 0;
    for (int k = 0; k <= int'(len); k++) begin
      beat = (addr & ~40'(bytes - 1)) + 40'(bytes * k);
      if (beat <= hi && beat + 40'(bytes - 1) >= lo) count++;
    end
    return count;
  endfunction

  // Bursts on each beat of the port_once ranges
  function automatic void once_count(input bit write, input logic [39:0] addr, input logic [7:0] len,
                                     input logic [2:0] size);
    int unsigned bytes;
    logic [39:0] beat;
    bytes = 1 << size;
    foreach (once_lo[i]) begin
      if (once_write[i] != write) continue;
      for (int k = 0; k <= int'(len); k++) begin
        beat = (addr & ~40'(bytes - 1)) + 40'(bytes * k);
        if (beat > once_hi[i] || beat + 40'(bytes - 1) < once_lo[i]) continue;
        if (once_seen[write].exists(beat)) once_seen[write][beat]++;
        else once_seen[write][beat] = 1;
      end
    end
  endfunction

  function automatic string kind_name(input bit write);
    string name;
    name = "read";
    if (write) name = "write";
    return name;
  endfunction

  always @(posedge i_clk) begin
    logic [39:0] beat_addr;
    int unsigned bytes;
    if (!mem_rst_n) begin
      for (int i = 0; i < AXI_NUM_IDS; i++) begin
        host_ar_addr[i].delete();
        host_ar_size[i].delete();
        host_ar_beat[i] = 0;
      end
    end else if (host_armed && i_rst_n) begin
      if (o_axi_arvalid && i_axi_arready) begin
        host_ar_addr[o_axi_arid].push_back(o_axi_araddr);
        host_ar_size[o_axi_arid].push_back(o_axi_arsize);
        host_ar_start[o_axi_araddr] = cycle;
        foreach (count_lo[i]) begin
          if (!count_write[i]) begin
            count_seen[i] += beats_in(o_axi_araddr, o_axi_arlen, o_axi_arsize, count_lo[i], count_hi[i]);
          end
        end
        if (watch_on && !watch_write && burst_touches(o_axi_araddr, o_axi_arlen, watch_lo, watch_hi)) begin
          watch_hit = 1'b1;
        end
        once_count(1'b0, o_axi_araddr, o_axi_arlen, o_axi_arsize);
      end

      // Each R beat's address from its burst, in order per ID
      if (i_axi_rvalid && o_axi_rready && host_ar_addr[i_axi_rid].size() != 0) begin
        bytes     = 1 << host_ar_size[i_axi_rid][0];
        beat_addr = (host_ar_addr[i_axi_rid][0] & ~40'(bytes - 1)) + 40'(bytes * host_ar_beat[i_axi_rid]);
        if (i_axi_rresp == 2'b00) host_beat_read[beat_addr] = cycle;
        if (i_axi_rlast) begin
          void'(host_ar_addr[i_axi_rid].pop_front());
          void'(host_ar_size[i_axi_rid].pop_front());
          host_ar_beat[i_axi_rid] = 0;
        end else begin
          host_ar_beat[i_axi_rid]++;
        end
      end

      if (o_axi_awvalid && i_axi_awready) begin
        foreach (count_lo[i]) begin
          if (count_write[i]) begin
            count_seen[i] += beats_in(o_axi_awaddr, o_axi_awlen, o_axi_awsize, count_lo[i], count_hi[i]);
          end
        end
        for (int k = 0; k < 2; k++) begin
          for (int i = 0; i < order_lo[k].size(); i++) begin
            if (!burst_touches(o_axi_awaddr, o_axi_awlen, order_lo[k][i], order_hi[k][i])) continue;
            if (order_count[k][i] == 0) order_first[k][i] = cycle;
            order_last[k][i] = cycle;
            order_count[k][i]++;
          end
        end
        if (watch_on && watch_write && burst_touches(o_axi_awaddr, o_axi_awlen, watch_lo, watch_hi)) begin
          watch_hit = 1'b1;
        end
        once_count(1'b1, o_axi_awaddr, o_axi_awlen, o_axi_awsize);
      end
    end
  end

  function automatic logic [39:0] host_slot(input int ring, input logic [15:0] pointer);
    logic [31:0] index;
    index = 32'(pointer) & ((32'd1 << ring_log2[ring]) - 32'd1);
    return ring_base[ring] + 40'(index) * 40'd64;
  endfunction

  // A read burst that starts at the first slot has been accepted since the
  // host last wrote the ring's tail, and every byte of the slots has come in
  // an OKAY R beat since. A job's own fetch starts at its JOB, so slots read
  // only as the tail of the previous job's burst do not count.
  function automatic bit host_slots_read(input int ring, input logic [15:0] first, input logic [15:0] last_end,
                                         output longint unsigned started);
    int unsigned bytes;
    logic [39:0] slot;
    logic [39:0] beat;
    started = 0;
    if (!host_ar_start.exists(host_slot(ring, first))) return 1'b0;
    started = host_ar_start[host_slot(ring, first)];
    if (started < host_tail_mark[ring]) return 1'b0;
    bytes = AXI_DATA_W / 8;
    for (logic [15:0] p = first; p != last_end; p++) begin
      slot = host_slot(ring, p);
      for (int b = 0; b < 64; b += bytes) begin
        beat = (slot + 40'(b)) & ~40'(bytes - 1);
        if (!host_beat_read.exists(beat) || host_beat_read[beat] < started) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Host sequence
  // ==========================================================================
  task automatic host_start();
    if (fault_set) u_mem.set_beat_fault(fault_lo, fault_hi, fault_resp, fault_count);
    once_seen[0].delete();
    once_seen[1].delete();
    foreach (watch_ring[i]) begin
      watch_started[i] = 1'b0;
      watch_trail[i]   = "";
      watch_samples[i] = 0;
    end
    if (host_op.size() == 0 && count_lo.size() == 0 && order_lo[0].size() == 0 &&
        once_lo.size() == 0 && watch_ring.size() == 0 && !fault_set) return;
    host_beat_read.delete();
    host_ar_start.delete();
    for (int r = 0; r < NUM_RINGS; r++) host_tail_mark[r] = cycle;
    foreach (count_seen[i]) count_seen[i] = 0;
    for (int k = 0; k < 2; k++) begin
      order_first[k].delete();
      order_last[k].delete();
      order_count[k].delete();
      for (int i = 0; i < order_lo[k].size(); i++) begin
        order_first[k].push_back(0);
        order_last[k].push_back(0);
        order_count[k].push_back(0);
      end
    end
    watch_on  = 1'b0;
    watch_hit = 1'b0;
    host_armed = 1'b1;
  endtask

  // One sample of each watched fetch pointer, taken at every host poll. The
  // trail keeps each new value with its cycle after the doorbell.
  task automatic host_sample();
    logic [31:0] data;
    logic [15:0] offset;
    logic [15:0] span;
    if (!host_armed || watch_ring.size() == 0) return;
    reg_read(REG_STATUS, poll_status);
    reg_read(REG_ERR_STATUS, poll_err);
    foreach (watch_ring[i]) begin
      reg_read(ring_reg(watch_ring[i], RING_FETCH), data);
      watch_samples[i]++;
      offset = data[15:0] - watch_low[i];
      span   = watch_high[i] - watch_low[i];
      if (offset > span) begin
        fail($sformatf("RING_%0d_FETCH reads %0d, outside %0d to %0d", watch_ring[i], data[15:0],
                       watch_low[i], watch_high[i]));
      end else if (watch_started[i] && offset < watch_last[i] - watch_low[i]) begin
        fail($sformatf("RING_%0d_FETCH moved back from %0d to %0d, %0d cycles after the doorbell (value@cycle:%s)",
                       watch_ring[i], watch_last[i], data[15:0], cycle - doorbell_cycle, watch_trail[i]));
      end
      if (!watch_started[i] || data[15:0] != watch_last[i]) begin
        watch_trail[i] = {watch_trail[i], $sformatf(" %0d@%0d", data[15:0], cycle - doorbell_cycle)};
      end
      watch_started[i] = 1'b1;
      watch_last[i]    = data[15:0];
    end
  endtask

  // The state that a host would read on a step that waits too long
  task automatic host_report();
    logic [31:0] status;
    logic [31:0] err;
    logic [31:0] jobs;
    logic [31:0] fetch;
    logic [31:0] enable;
    reg_read(REG_STATUS, status);
    reg_read(REG_ERR_STATUS, err);
    $display("NOTE at cycle %0d after the doorbell: STATUS 0x%08h, ERR_STATUS 0x%08h", cycle - doorbell_cycle,
             status, err);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (!ring_used[r]) continue;
      reg_read(ring_reg(r, RING_JOBS), jobs);
      reg_read(ring_reg(r, RING_FETCH), fetch);
      reg_read(ring_reg(r, RING_ENABLE), enable);
      $display("NOTE ring %0d: JOBS %0d, FETCH %0d, ENABLE %0d", r, jobs, fetch[15:0], enable[0]);
    end
  endtask

  task automatic host_flow();
    logic [31:0]     data;
    logic            err;
    longint unsigned started;
    string           detail;
    bit              timed_out;
    foreach (host_op[i]) begin
      detail = "";
      timed_out = 1'b0;
      case (host_op[i])
        "wait_running": begin
          do begin
            host_sample();
            reg_read(REG_STATUS, data);
            poll_status = data;
          end while (!data[2]);
        end
        "wait_fetched": begin
          while (!host_slots_read(int'(host_arg0[i]), 16'(host_arg1[i]), 16'(host_arg2[i]), started)) begin
            @(posedge i_clk);
          end
          detail = $sformatf(", its burst accepted %0d cycles after the doorbell", started - doorbell_cycle);
        end
        "wait_burst": begin
          watch_write = host_arg0[i][0];
          watch_lo    = host_arg1[i];
          watch_hi    = host_arg2[i];
          watch_hit   = 1'b0;
          watch_on    = 1'b1;
          while (!watch_hit) @(posedge i_clk);
          watch_on = 1'b0;
        end
        "wait_jobs": begin
          forever begin
            host_sample();
            reg_read(host_addr[i], data);
            poll_jobs = data;
            if (data == 32'(host_arg1[i])) break;
            if (data > 32'(host_arg1[i])) begin
              fail($sformatf("host step %0d (%s): %0d jobs counted, waited for %0d", i, host_text[i],
                             data, host_arg1[i]));
              break;
            end
          end
        end
        "wait_reg": begin
          started = cycle;
          forever begin
            host_sample();
            reg_read(host_addr[i], data);
            if (host_addr[i] == REG_STATUS) poll_status = data;
            if ((data & 32'(host_arg0[i])) == (32'(host_arg1[i]) & 32'(host_arg0[i]))) break;
            if (host_arg2[i] != 0 && cycle - started > longint'(host_arg2[i]) && !timed_out) begin
              // The report comes first, because the first simulator stops at a failure
              host_report();
              fail($sformatf("host step %0d (%s): register 0x%03h reads 0x%08h after %0d cycles",
                             i, host_text[i], host_addr[i], data, cycle - started));
              timed_out = 1'b1;
            end
          end
          detail = $sformatf(", after %0d cycles", cycle - started);
        end
        "wait_cycles": begin
          repeat (int'(host_arg0[i])) @(posedge i_clk);
        end
        "write": begin
          for (int r = 0; r < NUM_RINGS; r++) if (host_addr[i] == ring_reg(r, RING_TAIL)) host_tail_mark[r] = cycle;
          u_apb.apb_write_strb(host_addr[i], 32'(host_arg0[i]), 4'(host_arg1[i]), err);
          if (err !== 1'b0) fail($sformatf("host step %0d (%s): PSLVERR", i, host_text[i]));
        end
        "expect": begin
          reg_read(host_addr[i], data);
          if ((data & 32'(host_arg0[i])) !== (32'(host_arg1[i]) & 32'(host_arg0[i]))) begin
            fail($sformatf("host step %0d (%s): register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
                           i, host_text[i], host_addr[i], data, 32'(host_arg1[i]), 32'(host_arg0[i])));
          end
        end
        default: $fatal(1, "tb_top: host step %s has no action", host_op[i]);
      endcase
      $display("NOTE host step %0d done %0d cycles after the doorbell: %s%s", i, cycle - doorbell_cycle,
               host_text[i], detail);
    end
  endtask

  // A job fetched ahead may still start late, so the checks wait a while
  task automatic host_end();
    if (!host_armed) return;
    repeat (host_settle) @(posedge i_clk);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic check_host();
    int unsigned twice;
    int unsigned beats;
    int unsigned seen [logic [39:0]];
    if (fault_set && u_mem.beat_fault_bursts() != fault_count) begin
      fail($sformatf("the beat fault at 0x%010h answered %0d bursts, the case needs %0d", fault_lo,
                     u_mem.beat_fault_bursts(), fault_count));
    end
    if (!host_armed) return;
    foreach (once_lo[i]) begin
      twice = 0;
      beats = 0;
      seen = once_seen[once_write[i]];
      foreach (seen[beat]) begin
        if (beat > once_hi[i] || beat + 40'(AXI_DATA_W / 8 - 1) < once_lo[i]) continue;
        beats++;
        if (seen[beat] > 1) twice++;
      end
      $display("NOTE %0d %s beats in 0x%010h to 0x%010h taken, %0d of them more than once",
               beats, kind_name(once_write[i]), once_lo[i], once_hi[i], twice);
      if (twice != 0) begin
        fail($sformatf("%0d %s beats in 0x%010h to 0x%010h taken by more than one burst", twice,
                       kind_name(once_write[i]), once_lo[i], once_hi[i]));
      end
    end
    foreach (watch_ring[i]) begin
      $display("NOTE RING_%0d_FETCH in %0d samples (value@cycle):%s", watch_ring[i], watch_samples[i],
               watch_trail[i]);
      if (watch_samples[i] == 0) fail($sformatf("RING_%0d_FETCH was never sampled", watch_ring[i]));
    end
    foreach (count_lo[i]) begin
      $display("NOTE %0d %s beats in 0x%010h to 0x%010h, expected %0d",
               count_seen[i], kind_name(count_write[i]), count_lo[i], count_hi[i], count_want[i]);
      if (count_seen[i] != count_want[i]) begin
        fail($sformatf("%0d %s beats in 0x%010h to 0x%010h, expected %0d", count_seen[i],
                       kind_name(count_write[i]), count_lo[i], count_hi[i], count_want[i]));
      end
    end
    for (int i = 0; i < order_lo[0].size(); i++) begin
      if (order_count[0][i] == 0 || order_count[1][i] == 0) begin
        fail($sformatf("no write burst to 0x%010h (%0d) or to 0x%010h (%0d), so their order is unknown",
                       order_lo[0][i], order_count[0][i], order_lo[1][i], order_count[1][i]));
      end else if (order_last[0][i] >= order_first[1][i]) begin
        fail($sformatf("write bursts to 0x%010h at cycles %0d to %0d, to 0x%010h from cycle %0d: not all before",
                       order_lo[0][i], order_first[0][i], order_last[0][i], order_lo[1][i], order_first[1][i]));
      end
    end
    host_armed = 1'b0;
  endtask
