// ============================================================================
// tb_lut.sv  Table engine against reference-model vectors
// ============================================================================
module tb_lut;
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_lut_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // ==========================================================================
  // Engine
  // ==========================================================================
  logic  load_valid;
  logic  load_first;
  func_e load_func;
  word_t load_data;

  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] req_valid;
  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] req_ready;
  func_e [LUT_PORTS-1:0]                 req_func;
  fi32_t [LUT_PORTS-1:0][LUT_LANES-1:0]  req_value;
  logic  [LUT_PORTS-1:0][LUT_GROUPS-1:0] rsp_valid;
  fi32_t [LUT_LANES-1:0]                 rsp_value;

  cpr_lut u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_load_valid(load_valid),
    .i_load_first(load_first),
    .i_load_func (load_func),
    .i_load_data (load_data),
    .i_req_valid (req_valid),
    .o_req_ready (req_ready),
    .i_req_func  (req_func),
    .i_req_value (req_value),
    .o_rsp_valid (rsp_valid),
    .o_rsp_value (rsp_value)
  );

  // ==========================================================================
  // Vectors and table images
  // ==========================================================================
  typedef struct packed {
    func_e func;
    fi32_t value;
    fi32_t want;
  } vector_t;

  typedef struct packed {
    func_e                  func;
    logic                   first;
    word_t                  data;
  } load_t;

  vector_t vectors_a[$];
  vector_t vectors_b[$];
  string   case_dir;

  task automatic read_vectors();
    int    fd;
    string line;
    string set;
    int    func;
    logic [31:0] value, want;
    fd = $fopen({case_dir, "/vectors.hex"}, "r");
    if (fd == 0) $fatal(1, "tb_lut: cannot open %s/vectors.hex", case_dir);
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%s %d %h %h", set, func, value, want) != 4) begin
        $fatal(1, "tb_lut: bad line %s", line);
      end
      if (set == "a") vectors_a.push_back('{func: func_e'(func), value: value, want: want});
      else            vectors_b.push_back('{func: func_e'(func), value: value, want: want});
    end
    $fclose(fd);
  endtask

  load_t load_q[$];

  task automatic queue_tables(string set);
    int    fd;
    string line;
    int    func;
    int    last;
    word_t data;
    fd = $fopen($sformatf("%s/tables_%s_b%0d.hex", case_dir, set, BLOCK), "r");
    if (fd == 0) $fatal(1, "tb_lut: cannot open the %s tables", set);
    last = 0;
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%d %h", func, data) != 2) $fatal(1, "tb_lut: bad line %s", line);
      load_q.push_back('{func: func_e'(func), first: func != last, data: data});
      last = func;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Requests and expected results
  // ==========================================================================
  typedef struct packed {
    func_e                         func;
    logic [LUT_GROUPS-1:0]         mask;
    logic [DRAIN_LANES-1:0]        real_lane;
    fi32_t [DRAIN_LANES-1:0]       value;
    fi32_t [DRAIN_LANES-1:0]       want;
  } request_t;

  typedef struct packed {
    int                           due;
    int                           half;
    logic [LUT_LANES-1:0]         real_lane;
    fi32_t [LUT_LANES-1:0]        value;
    fi32_t [LUT_LANES-1:0]        want;
    func_e                        func;
  } expect_t;

  request_t port_q[LUT_PORTS][$];
  expect_t  expect_q[LUT_PORTS][$];
  request_t current[LUT_PORTS];
  logic [LUT_GROUPS-1:0] remaining[LUT_PORTS];
  int       idle[LUT_PORTS];
  bit       random_gaps;
  int       cycle;
  int       errors;
  int       checked;
  int       last_accept;
  longint   lanes_taken;
  int       busy_cycles;
  int       shared_cycles;
  int       turn;

  // Splits the vectors into requests of one function. With random masks a
  // request may fill only some groups of lanes.
  task automatic queue_requests(vector_t vectors[$], int ports, bit random_masks);
    int n;
    int port;
    n = 0;
    port = 0;
    while (n < vectors.size()) begin
      request_t req;
      func_e    func;
      func = vectors[n].func;
      req = '0;
      req.func = func;
      req.mask = random_masks ? LUT_GROUPS'($urandom_range(1, (1 << LUT_GROUPS) - 1)) : '1;
      for (int l = 0; l < DRAIN_LANES; l++) begin
        req.value[l] = fi32_t'($urandom);
        if (req.mask[l / LUT_LANES] && n < vectors.size() && vectors[n].func == func) begin
          req.value[l] = vectors[n].value;
          req.want[l] = vectors[n].want;
          req.real_lane[l] = 1'b1;
          n++;
        end
      end
      for (int h = 0; h < LUT_GROUPS; h++) begin
        if (req.real_lane[h*LUT_LANES+:LUT_LANES] == '0) req.mask[h] = 1'b0;
      end
      if (req.mask != '0) begin
        port_q[port].push_back(req);
        port = (port + 1) % ports;
      end
    end
  endtask

  function automatic bit quiet();
    for (int p = 0; p < LUT_PORTS; p++) begin
      if (port_q[p].size() != 0 || remaining[p] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit drained();
    for (int p = 0; p < LUT_PORTS; p++) begin
      if (expect_q[p].size() != 0) return 1'b0;
    end
    return quiet() && load_q.size() == 0;
  endfunction

  // ==========================================================================
  // Cycle loop: drive at the falling edge, sample before the rising edge
  // ==========================================================================
  task automatic run_cycles();
    forever begin
      logic [LUT_PORTS-1:0][LUT_GROUPS-1:0] taken;
      logic [LUT_PORTS-1:0] busy;

      @(negedge clk);
      load_valid = 1'b0;
      load_first = 1'b0;
      load_func  = func_e'($urandom_range(0, 7));
      load_data  = {WORD_W / 32{$urandom}};
      if (load_q.size() != 0) begin
        load_valid = 1'b1;
        load_first = load_q[0].first;
        load_func  = load_q[0].func;
        load_data  = load_q[0].data;
      end

      for (int p = 0; p < LUT_PORTS; p++) begin
        if (remaining[p] == '0 && port_q[p].size() != 0) begin
          if (idle[p] > 0) begin
            idle[p]--;
          end else begin
            current[p]   = port_q[p].pop_front();
            remaining[p] = current[p].mask;
            idle[p]      = (random_gaps && $urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
          end
        end
        // A port presents its lowest waiting group
        req_valid[p] = remaining[p] & -remaining[p];
        req_func[p]  = remaining[p] != '0 ? current[p].func : func_e'($urandom_range(0, 7));
        req_value[p] = {LUT_LANES{fi32_t'($urandom)}};
        for (int h = 0; h < LUT_GROUPS; h++) begin
          if (req_valid[p][h]) req_value[p] = current[p].value[h*LUT_LANES+:LUT_LANES];
        end
      end

      #3;
      if (load_q.size() != 0) void'(load_q.pop_front());

      // Lane grant
      for (int p = 0; p < LUT_PORTS; p++) begin
        taken[p] = req_valid[p] & req_ready[p];
        busy[p]  = |req_valid[p];
      end
      // One group a cycle, the ports in turn when both request
      for (int p = 0; p < LUT_PORTS; p++) begin
        logic [LUT_GROUPS-1:0] want_taken;
        want_taken = req_valid[p];
        if (&busy && LUT_PORTS > 1 && p != turn) want_taken = '0;
        if (taken[p] !== want_taken) begin
          errors++;
          $display("tb_lut: cycle %0d port %0d valid %b ready %b, expected %b taken", cycle, p,
                   req_valid[p], req_ready[p], want_taken);
        end
      end
      if (|busy) busy_cycles++;
      if (&busy && LUT_PORTS > 1) begin
        shared_cycles++;
        turn = 1 - turn;
      end

      // Results due in this cycle
      for (int p = 0; p < LUT_PORTS; p++) begin
        logic [LUT_GROUPS-1:0] due;
        due = '0;
        while (expect_q[p].size() != 0 && expect_q[p][0].due == cycle) begin
          expect_t item;
          item = expect_q[p].pop_front();
          due[item.half] = 1'b1;
          for (int l = 0; l < LUT_LANES; l++) begin
            fi32_t got;
            got = rsp_value[l];
            if (!item.real_lane[l]) continue;
            checked++;
            if (got !== item.want[l]) begin
              errors++;
              if (errors < 30) begin
                $display("tb_lut: cycle %0d port %0d lane %0d func %0d in %h got %h want %h",
                         cycle, p, item.half * LUT_LANES + l, item.func, item.value[l], got,
                         item.want[l]);
              end
            end
          end
        end
        if (expect_q[p].size() != 0 && expect_q[p][0].due < cycle) begin
          errors++;
          $display("tb_lut: cycle %0d port %0d result missed", cycle, p);
          void'(expect_q[p].pop_front());
        end
        if (rsp_valid[p] !== due) begin
          errors++;
          if (errors < 30) $display("tb_lut: cycle %0d port %0d result valid %b, expected %b",
                                    cycle, p, rsp_valid[p], due);
        end
      end

      // Taken groups
      for (int p = 0; p < LUT_PORTS; p++) begin
        for (int h = 0; h < LUT_GROUPS; h++) begin
          if (taken[p][h]) begin
            expect_t item;
            item.due       = cycle + LUT_LAT;
            item.half      = h;
            item.real_lane = current[p].real_lane[h*LUT_LANES+:LUT_LANES];
            item.value     = current[p].value[h*LUT_LANES+:LUT_LANES];
            item.want      = current[p].want[h*LUT_LANES+:LUT_LANES];
            item.func      = current[p].func;
            expect_q[p].push_back(item);
            lanes_taken += LUT_LANES;
            last_accept = cycle;
          end
        end
        remaining[p] &= ~taken[p];
      end

      @(posedge clk);
      cycle++;
    end
  endtask

  task automatic wait_until_quiet();
    while (!quiet()) @(negedge clk);
  endtask

  task automatic wait_until_drained();
    while (!drained()) @(negedge clk);
    repeat (LUT_LAT + 2) @(negedge clk);
  endtask

  // Throughput of one phase in lanes a busy cycle, which with requests
  // waiting in every cycle must be the engine's eight values a cycle
  task automatic report_rate(string name, int start_cycles, longint start_lanes);
    longint lanes;
    longint cycles;
    lanes  = lanes_taken - start_lanes;
    cycles = longint'(busy_cycles - start_cycles);
    $display("tb_lut: %s %0d lanes in %0d busy cycles", name, lanes, cycles);
    if (cycles == 0 || lanes != cycles * LUT_LANES) begin
      errors++;
      $display("tb_lut: %s took fewer than %0d values a busy cycle", name, LUT_LANES);
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int     want_checked;
    int     start_cycles;
    longint start_lanes;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_lut: +case= is required");
    read_vectors();
    errors = 0;
    checked = 0;
    cycle = 0;
    lanes_taken = 0;
    busy_cycles = 0;
    shared_cycles = 0;
    turn = 0;
    random_gaps = 1'b0;
    for (int p = 0; p < LUT_PORTS; p++) begin
      remaining[p] = '0;
      idle[p] = 0;
      current[p] = '0;
    end
    load_valid = 1'b0;
    req_valid = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    fork
      run_cycles();
    join_none

    // Set A, then each port alone with whole beats
    queue_tables("a");
    wait_until_drained();
    want_checked = 0;
    for (int p = 0; p < LUT_PORTS; p++) begin
      start_cycles = busy_cycles;
      start_lanes = lanes_taken;
      queue_requests(vectors_a, 1, 1'b0);
      if (p == 1) begin
        port_q[1] = port_q[0];
        port_q[0] = {};
      end
      wait_until_drained();
      want_checked += vectors_a.size();
      report_rate($sformatf("port %0d alone:", p), start_cycles, start_lanes);
    end

    // Both ports at once with whole beats: a group of each port every other
    // cycle
    if (LUT_PORTS > 1) begin
      start_cycles = busy_cycles;
      start_lanes = lanes_taken;
      queue_requests(vectors_a, LUT_PORTS, 1'b0);
      wait_until_drained();
      want_checked += vectors_a.size();
      report_rate("both ports:", start_cycles, start_lanes);
      if (shared_cycles < vectors_a.size() / LUT_LANES) begin
        errors++;
        $display("tb_lut: both ports requested in only %0d cycles", shared_cycles);
      end
    end

    // Random groups and gaps, then set B loaded behind the last lookups
    random_gaps = 1'b1;
    queue_requests(vectors_a, LUT_PORTS, 1'b1);
    wait_until_quiet();
    want_checked += vectors_a.size();
    while (cycle - last_accept < LUT_READ_AT + 1) @(negedge clk);
    if (drained()) begin
      errors++;
      $display("tb_lut: no lookup in flight when the second tables load");
    end
    queue_tables("b");
    while (load_q.size() != 0) @(negedge clk);
    queue_requests(vectors_b, LUT_PORTS, 1'b1);
    wait_until_drained();
    want_checked += vectors_b.size();

    if (errors != 0 || checked != want_checked) begin
      $display("FAIL tb_lut: %0d errors, %0d of %0d results checked", errors, checked,
               want_checked);
      $fatal(1);
    end
    $display("PASS tb_lut: %0d results checked, %0d ports, %0d lanes, latency %0d", checked,
             LUT_PORTS, LUT_LANES, LUT_LAT);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 400_000);
    $display("FAIL tb_lut: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
