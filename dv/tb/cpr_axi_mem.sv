// ============================================================================
// cpr_axi_mem.sv  AXI4 slave memory model with protocol checks
// ============================================================================
module cpr_axi_mem #(
  parameter int unsigned ID_W   = 2,
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned DATA_W = 256
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Write address
  input  logic [ID_W-1:0]   i_awid,
  input  logic [ADDR_W-1:0] i_awaddr,
  input  logic [7:0]        i_awlen,
  input  logic [2:0]        i_awsize,
  input  logic [1:0]        i_awburst,
  input  logic              i_awlock,
  input  logic [3:0]        i_awcache,
  input  logic [2:0]        i_awprot,
  input  logic              i_awvalid,
  output logic              o_awready,

  // Write data
  input  logic [DATA_W-1:0]   i_wdata,
  input  logic [DATA_W/8-1:0] i_wstrb,
  input  logic                i_wlast,
  input  logic                i_wvalid,
  output logic                o_wready,

  // Write response
  output logic [ID_W-1:0]   o_bid,
  output logic [1:0]        o_bresp,
  output logic              o_bvalid,
  input  logic              i_bready,

  // Read address
  input  logic [ID_W-1:0]   i_arid,
  input  logic [ADDR_W-1:0] i_araddr,
  input  logic [7:0]        i_arlen,
  input  logic [2:0]        i_arsize,
  input  logic [1:0]        i_arburst,
  input  logic              i_arlock,
  input  logic [3:0]        i_arcache,
  input  logic [2:0]        i_arprot,
  input  logic              i_arvalid,
  output logic              o_arready,

  // Read data
  output logic [ID_W-1:0]   o_rid,
  output logic [DATA_W-1:0] o_rdata,
  output logic [1:0]        o_rresp,
  output logic              o_rlast,
  output logic              o_rvalid,
  input  logic              i_rready
);

  // Record fields are used in part by each channel
  /* verilator lint_off UNUSEDSIGNAL */

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned BYTES     = DATA_W / 8;
  localparam int unsigned STRB_W    = BYTES;
  localparam int unsigned BEAT_SIZE = $clog2(BYTES);
  localparam int unsigned MAX_LEN   = 15;
  localparam int unsigned PAGE      = 4096;
  localparam int unsigned REPORT_MAX = 20;
  localparam int unsigned NUM_IDS   = 2 ** ID_W;
  localparam logic [ADDR_W-1:0] BYTE_MASK = ADDR_W'(BYTES - 1);

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    addr_t           addr;
    logic [ID_W-1:0] id;
    logic [7:0]      len;
    logic [1:0]      resp;
    logic [7:0]      err_beat;
    logic            beat_fault;
    logic [31:0]     serial;
    logic [63:0]     ready;
  } burst_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  int unsigned ar_ready_pct     = 100;
  int unsigned aw_ready_pct     = 100;
  int unsigned w_ready_pct      = 100;
  int unsigned r_bubble_pct     = 0;
  int unsigned rd_lat_min       = 8;
  int unsigned rd_lat_max       = 8;
  int unsigned rd_lat_long_pct  = 0;
  int unsigned rd_lat_long      = 0;
  int unsigned b_lat_min        = 4;
  int unsigned b_lat_max        = 4;
  bit          reorder          = 1'b0;
  bit          fill_random      = 1'b0;

  // Interleaving: the chance of a switch to another ID's burst at each beat,
  // and error responses that start at a later beat of their burst
  int unsigned interleave_pct   = 0;
  bit          err_mid_burst    = 1'b0;

  // Error injection: the Nth read burst (1-based, 0 off) and one address range
  int unsigned err_read_nth     = 0;
  logic [1:0]  err_read_resp    = RESP_SLVERR;
  bit          err_range_on     = 1'b0;
  addr_t       err_range_lo     = '0;
  addr_t       err_range_hi     = '0;
  logic [1:0]  err_range_resp   = RESP_SLVERR;

  // Beat fault: R beats that hold a byte of the range are answered with its
  // response, in the first bursts that touch it (every burst when the count
  // is zero), and the other beats of those bursts with OKAY
  bit          beat_fault_on    = 1'b0;
  addr_t       beat_fault_lo    = '0;
  addr_t       beat_fault_hi    = '0;
  logic [1:0]  beat_fault_resp  = RESP_SLVERR;
  int unsigned beat_fault_count = 0;
  int unsigned beat_fault_used  = 0;

  // Read latency by address range, first match. With a range set, read data
  // is returned from the oldest ready burst of any ID, so a short latency can
  // overtake a long one of another ID.
  addr_t       lat_range_lo [$];
  addr_t       lat_range_hi [$];
  int unsigned lat_range_cycles [$];

  // Bursts answered with an error, first and last byte
  addr_t       err_burst_lo [$];
  addr_t       err_burst_hi [$];
  int          err_burst_id [$];

  // ==========================================================================
  // State
  // ==========================================================================
  logic [7:0]  mem [addr_t];
  logic [DATA_W+STRB_W-1:0] wbeat [longint];

  burst_t      rd_q   [$];
  burst_t      aw_q   [$];
  burst_t      b_q    [$];
  logic [DATA_W+STRB_W:0] w_q [$];

  longint unsigned cycle = 0;
  int unsigned     serial_next = 0;
  int unsigned     rd_count = 0;

  // Burst accounting: every accepted burst must retire exactly once
  int unsigned     rd_accepted = 0;
  int unsigned     rd_retired  = 0;
  int unsigned     wr_accepted = 0;
  int unsigned     wr_retired  = 0;
  int unsigned     rd_err_sent = 0;
  int unsigned     wr_err_sent = 0;
  int unsigned     max_rd_out  = 0;
  int unsigned     max_wr_out  = 0;
  bit              retired [int unsigned];
  int unsigned     violations = 0;

  // Read channel progress
  bit              r_active = 1'b0;
  burst_t          r_cur;
  int unsigned     r_beat = 0;
  int unsigned     w_beat = 0;

  // Open read bursts, one per ID, when interleaving
  bit              r_open      [NUM_IDS];
  burst_t          r_open_b    [NUM_IDS];
  int unsigned     r_open_beat [NUM_IDS];
  int              r_last_id   = -1;
  int unsigned     r_interleaved = 0;
  int unsigned     r_shared = 0;
  int unsigned     r_err_mid = 0;

  // Output shadows, copied to the ports with nonblocking assignments
  logic              arready_s;
  logic              awready_s;
  logic              wready_s;
  logic              rvalid_s;
  logic [ID_W-1:0]   rid_s;
  logic [DATA_W-1:0] rdata_s;
  logic [1:0]        rresp_s;
  logic              rlast_s;
  logic              bvalid_s;
  logic [ID_W-1:0]   bid_s;
  logic [1:0]        bresp_s;

  // Previous-cycle view for the stability checks
  logic              ar_wait_q = 1'b0;
  logic              aw_wait_q = 1'b0;
  logic              w_wait_q  = 1'b0;
  logic [ID_W+ADDR_W+8+3+2+1+4+3-1:0] ar_pay_q;
  logic [ID_W+ADDR_W+8+3+2+1+4+3-1:0] aw_pay_q;
  logic [DATA_W+STRB_W:0]             w_pay_q;

  // ==========================================================================
  // Configuration tasks
  // ==========================================================================
  function automatic void set_mode(input string name);
    if (name == "simple") begin
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct  = 100;
      r_bubble_pct = 0;
      rd_lat_min   = 8;
      rd_lat_max   = 8;
      rd_lat_long_pct = 0;
      b_lat_min    = 4;
      b_lat_max    = 4;
      reorder      = 1'b0;
      interleave_pct = 0;
      err_mid_burst  = 1'b0;
    end else if (name == "random") begin
      ar_ready_pct = 55;
      aw_ready_pct = 55;
      w_ready_pct  = 70;
      r_bubble_pct = 20;
      rd_lat_min   = 1;
      rd_lat_max   = 40;
      rd_lat_long_pct = 10;
      rd_lat_long  = 250;
      b_lat_min    = 0;
      b_lat_max    = 60;
      reorder      = 1'b1;
      interleave_pct = 0;
      err_mid_burst  = 1'b0;
    end else if (name == "interleave") begin
      // Short and varied latencies keep several IDs ready at once
      ar_ready_pct = 80;
      aw_ready_pct = 70;
      w_ready_pct  = 80;
      r_bubble_pct = 10;
      rd_lat_min   = 1;
      rd_lat_max   = 30;
      rd_lat_long_pct = 5;
      rd_lat_long  = 200;
      b_lat_min    = 0;
      b_lat_max    = 40;
      reorder      = 1'b1;
      interleave_pct = 50;
      err_mid_burst  = 1'b1;
    end else if (name == "fixed") begin
      // Read latency counts from the AR handshake to the first R beat
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct  = 100;
      r_bubble_pct = 0;
      rd_lat_min   = 180;
      rd_lat_max   = 180;
      rd_lat_long_pct = 0;
      b_lat_min    = 180;
      b_lat_max    = 180;
      reorder      = 1'b0;
      interleave_pct = 0;
      err_mid_burst  = 1'b0;
    end else begin
      $fatal(1, "cpr_axi_mem: unknown mode %s", name);
    end
    apply_plusargs();
    $display("NOTE memory %s: ready %0d/%0d/%0d%%, read latency %0d-%0d, B latency %0d-%0d, reorder %0d, interleave %0d%%",
             name, ar_ready_pct, aw_ready_pct, w_ready_pct, rd_lat_min, rd_lat_max, b_lat_min,
             b_lat_max, reorder, interleave_pct);
  endfunction

  function automatic void apply_plusargs();
    int unsigned value;
    if ($value$plusargs("axi_ar_ready_pct=%d", value)) ar_ready_pct = value;
    if ($value$plusargs("axi_aw_ready_pct=%d", value)) aw_ready_pct = value;
    if ($value$plusargs("axi_w_ready_pct=%d", value))  w_ready_pct  = value;
    if ($value$plusargs("axi_r_bubble_pct=%d", value)) r_bubble_pct = value;
    if ($value$plusargs("axi_rd_lat_min=%d", value))   rd_lat_min   = value;
    if ($value$plusargs("axi_rd_lat_max=%d", value))   rd_lat_max   = value;
    if ($value$plusargs("axi_b_lat_min=%d", value))    b_lat_min    = value;
    if ($value$plusargs("axi_b_lat_max=%d", value))    b_lat_max    = value;
    if ($value$plusargs("axi_reorder=%d", value))      reorder      = (value != 0);
    if ($value$plusargs("axi_interleave_pct=%d", value)) interleave_pct = value;
    if ($value$plusargs("axi_fill_random=%d", value))  fill_random  = (value != 0);
    if ($value$plusargs("axi_err_read=%d", value))     err_read_nth = value;
    if ($value$plusargs("axi_err_decerr=%d", value)) begin
      err_read_resp  = (value != 0) ? RESP_DECERR : RESP_SLVERR;
      err_range_resp = err_read_resp;
    end
    if (rd_lat_max < rd_lat_min) rd_lat_max = rd_lat_min;
    if (b_lat_max < b_lat_min) b_lat_max = b_lat_min;
  endfunction

  // Fixed read latency from the case; a plusarg still takes precedence
  function automatic void set_read_latency(input int unsigned cycles);
    rd_lat_min = cycles;
    rd_lat_max = cycles;
    rd_lat_long_pct = 0;
    apply_plusargs();
    $display("NOTE memory read latency %0d-%0d", rd_lat_min, rd_lat_max);
  endfunction

  function automatic void set_error_read(input int unsigned nth, input logic [1:0] resp);
    err_read_nth  = nth;
    err_read_resp = resp;
  endfunction

  function automatic void set_error_range(input addr_t lo, input addr_t hi,
                                          input logic [1:0] resp);
    err_range_on   = 1'b1;
    err_range_lo   = lo;
    err_range_hi   = hi;
    err_range_resp = resp;
  endfunction

  function automatic void clear_error_range();
    err_range_on = 1'b0;
  endfunction

  function automatic void set_beat_fault(input addr_t lo, input addr_t hi, input logic [1:0] resp,
                                         input int unsigned count);
    beat_fault_on    = 1'b1;
    beat_fault_lo    = lo;
    beat_fault_hi    = hi;
    beat_fault_resp  = resp;
    beat_fault_count = count;
    beat_fault_used  = 0;
  endfunction

  // Bursts that the beat fault has answered so far
  function automatic int unsigned beat_fault_bursts();
    return beat_fault_used;
  endfunction

  function automatic void add_read_latency(input addr_t lo, input addr_t hi, input int unsigned cycles);
    lat_range_lo.push_back(lo);
    lat_range_hi.push_back(hi);
    lat_range_cycles.push_back(cycles);
    $display("NOTE memory read latency %0d for bursts touching 0x%010h to 0x%010h", cycles, lo, hi);
  endfunction

  function automatic void clear_error_log();
    err_burst_lo.delete();
    err_burst_hi.delete();
    err_burst_id.delete();
  endfunction

  // An error burst with this ID holds the address
  function automatic bit error_burst_holds(input addr_t addr, input int id);
    foreach (err_burst_lo[i]) begin
      if (addr >= err_burst_lo[i] && addr <= err_burst_hi[i] && id == err_burst_id[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void note_error(input burst_t b);
    if (b.resp == RESP_OKAY) return;
    err_burst_lo.push_back(b.addr);
    err_burst_hi.push_back(beat_addr(b.addr, int'(b.len)) | BYTE_MASK);
    err_burst_id.push_back(int'(b.id));
  endfunction

  // ==========================================================================
  // Backdoor access
  // ==========================================================================
  function automatic void clear();
    mem.delete();
  endfunction

  function automatic void write_byte(input addr_t addr, input logic [7:0] data);
    mem[addr] = data;
  endfunction

  function automatic logic [7:0] read_byte(input addr_t addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic bit has_byte(input addr_t addr);
    return mem.exists(addr) ? 1'b1 : 1'b0;
  endfunction

  // Memory that the case does not list is zero. A pattern can be chosen
  // instead to show a design that uses bytes outside what it asked for.
  function automatic logic [7:0] fetch_byte(input addr_t addr);
    if (mem.exists(addr)) return mem[addr];
    if (!fill_random) return 8'h00;
    return 8'(addr[7:0] ^ addr[15:8] ^ 8'h5a);
  endfunction

  // Lines "AAAAAAAAAA DATA": 32 bytes, byte 0 in the last two digits
  task automatic load_hex(input string path, output int unsigned lines);
    int    fd;
    int    count;
    string line;
    logic [63:0]  addr;
    logic [255:0] data;
    lines = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cpr_axi_mem: cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      if (is_blank(line)) continue;
      count = $sscanf(line, "%h %h", addr, data);
      if (count != 2) $fatal(1, "cpr_axi_mem: bad line in %s: %s", path, line);
      if (addr[4:0] != 5'd0 || addr[63:ADDR_W] != '0) begin
        $fatal(1, "cpr_axi_mem: bad address in %s: %s", path, line);
      end
      for (int b = 0; b < 32; b++) begin
        mem[addr_t'(addr) + addr_t'(b)] = data[8*b+:8];
      end
      lines++;
    end
    $fclose(fd);
  endtask

  // Lines "AAAAAAAAAA DATA MASK": mask bit b means byte b must match
  task automatic compare_hex(input string path, output int unsigned mismatches,
                             output int unsigned checked);
    int    fd;
    int    count;
    string line;
    logic [63:0]  addr;
    logic [255:0] data;
    logic [31:0]  mask;
    addr_t        byte_addr;
    mismatches = 0;
    checked = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cpr_axi_mem: cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      if (is_blank(line)) continue;
      count = $sscanf(line, "%h %h %h", addr, data, mask);
      if (count != 3) $fatal(1, "cpr_axi_mem: bad line in %s: %s", path, line);
      if (addr[4:0] != 5'd0 || addr[63:ADDR_W] != '0) begin
        $fatal(1, "cpr_axi_mem: bad address in %s: %s", path, line);
      end
      for (int b = 0; b < 32; b++) begin
        if (!mask[b]) continue;
        checked++;
        byte_addr = addr_t'(addr) + addr_t'(b);
        if (!mem.exists(byte_addr) || mem[byte_addr] !== data[8*b+:8]) begin
          if (mismatches < REPORT_MAX) begin
            if (mem.exists(byte_addr)) begin
              $display("MISMATCH addr=0x%010h expected=%02h seen=%02h", byte_addr,
                       data[8*b+:8], mem[byte_addr]);
            end else begin
              $display("MISMATCH addr=0x%010h expected=%02h seen=never written",
                       byte_addr, data[8*b+:8]);
            end
          end
          mismatches++;
        end
      end
    end
    $fclose(fd);
  endtask

  // The lines of an expect file as they are in memory, unwritten bytes zero
  task automatic dump_hex(input string expect_path, input string out_path);
    int    fd;
    int    out;
    string line;
    logic [63:0]  addr;
    logic [255:0] data;
    logic [31:0]  mask;
    fd = $fopen(expect_path, "r");
    if (fd == 0) $fatal(1, "cpr_axi_mem: cannot open %s", expect_path);
    out = $fopen(out_path, "w");
    if (out == 0) $fatal(1, "cpr_axi_mem: cannot write %s", out_path);
    while ($fgets(line, fd) > 0) begin
      if (is_blank(line)) continue;
      if ($sscanf(line, "%h %h %h", addr, data, mask) != 3) begin
        $fatal(1, "cpr_axi_mem: bad line in %s: %s", expect_path, line);
      end
      for (int b = 0; b < 32; b++) begin
        data[8*b+:8] = mem.exists(addr_t'(addr) + addr_t'(b)) ? mem[addr_t'(addr) + addr_t'(b)] : 8'h00;
      end
      $fwrite(out, "%010h %064h\n", addr[39:0], data);
    end
    $fclose(fd);
    $fclose(out);
  endtask

  function automatic bit is_blank(input string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") return 1'b1;
      if (line[i] != " " && line[i] != 8'd9 && line[i] != 8'd10 && line[i] != 8'd13) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Status
  // ==========================================================================
  function automatic int unsigned reads_outstanding();
    return rd_accepted - rd_retired;
  endfunction

  function automatic int unsigned writes_outstanding();
    return wr_accepted - wr_retired;
  endfunction

  function automatic int unsigned w_beats_pending();
    return w_q.size();
  endfunction

  function automatic int unsigned violation_count();
    return violations;
  endfunction

  // R beats sent while a burst of another ID was open with beats to come
  function automatic int unsigned interleaved_beats();
    return r_interleaved;
  endfunction

  // Read bursts answered OKAY on their first beat and with an error later
  function automatic int unsigned mid_error_bursts();
    return r_err_mid;
  endfunction

  // R beats sent while another ID had an open or ready burst
  function automatic int unsigned shared_beats();
    return r_shared;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int unsigned pick(input int unsigned lo, input int unsigned hi);
    if (hi <= lo) return lo;
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(input int unsigned pct);
    if (pct >= 100) return 1'b1;
    if (pct == 0) return 1'b0;
    return ($urandom_range(99, 0) < pct) ? 1'b1 : 1'b0;
  endfunction

  function automatic addr_t beat_addr(input addr_t addr, input int unsigned beat);
    addr_t base;
    base = addr & ~BYTE_MASK;
    return base + addr_t'(beat * BYTES);
  endfunction

  function automatic bit touches(input addr_t addr, input logic [7:0] len,
                                 input addr_t lo, input addr_t hi);
    addr_t first;
    addr_t last;
    first = addr & ~BYTE_MASK;
    last  = first + addr_t'(32'((int'(len) + 1) * BYTES - 1));
    return (first <= hi && last >= lo) ? 1'b1 : 1'b0;
  endfunction

  function automatic void violation(input string what);
    violations++;
    $error("cpr_axi_mem: %s (cycle %0d)", what, cycle);
  endfunction

  // Address channel rules shared by AR and AW
  function automatic void check_addr(input string ch, input addr_t addr, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst,
                                     input logic lock, input logic [3:0] cache,
                                     input logic [2:0] prot);
    addr_t first;
    addr_t last;
    if ($isunknown({addr, len, size, burst, lock, cache, prot})) begin
      violation($sformatf("%s payload has X or Z", ch));
      return;
    end
    if (burst != 2'b01) violation($sformatf("%s burst type %0d is not INCR", ch, burst));
    if (int'(len) > MAX_LEN) violation($sformatf("%s len %0d above %0d", ch, len, MAX_LEN));
    if (size != 3'(BEAT_SIZE)) violation($sformatf("%s size %0d is not a full beat", ch, size));
    if (lock != 1'b0) violation($sformatf("%s lock set", ch));
    if (cache != 4'b0011) violation($sformatf("%s cache %b, not 0011", ch, cache));
    if (prot != 3'b000) violation($sformatf("%s prot %b, not 000", ch, prot));
    first = addr;
    last  = (addr & ~BYTE_MASK) + addr_t'(32'((int'(len) + 1) * BYTES - 1));
    if ((first / addr_t'(PAGE)) != (last / addr_t'(PAGE))) begin
      violation($sformatf("%s 0x%010h len %0d crosses 4 KB", ch, addr, len));
    end
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================
  // All state is updated with blocking assignments inside this one process
  // and copied to the output ports with nonblocking assignments, so the design
  // always samples the value of the previous cycle.
  initial begin
    arready_s = 1'b0;
    awready_s = 1'b0;
    wready_s  = 1'b0;
    rvalid_s  = 1'b0;
    rid_s     = '0;
    rdata_s   = '0;
    rresp_s   = RESP_OKAY;
    rlast_s   = 1'b0;
    bvalid_s  = 1'b0;
    bid_s     = '0;
    bresp_s   = RESP_OKAY;
    drive_outputs();
    forever begin
      @(posedge i_clk);
      cycle++;
      if (!i_rst_n) begin
        drop_state();
      end else begin
        step();
      end
      drive_outputs();
    end
  end

  task automatic drive_outputs();
    o_arready <= arready_s;
    o_awready <= awready_s;
    o_wready  <= wready_s;
    o_rvalid  <= rvalid_s;
    o_rid     <= rid_s;
    o_rdata   <= rdata_s;
    o_rresp   <= rresp_s;
    o_rlast   <= rlast_s;
    o_bvalid  <= bvalid_s;
    o_bid     <= bid_s;
    o_bresp   <= bresp_s;
  endtask

  // Own reset: every outstanding burst is forgotten
  function automatic void drop_state();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_q.delete();
    wbeat.delete();
    retired.delete();
    r_active    = 1'b0;
    r_beat      = 0;
    w_beat      = 0;
    r_last_id   = -1;
    for (int i = 0; i < NUM_IDS; i++) r_open[i] = 1'b0;
    rd_accepted = 0;
    rd_retired  = 0;
    wr_accepted = 0;
    wr_retired  = 0;
    rd_count    = 0;
    arready_s   = 1'b0;
    awready_s   = 1'b0;
    wready_s    = 1'b0;
    rvalid_s    = 1'b0;
    rlast_s     = 1'b0;
    bvalid_s    = 1'b0;
    ar_wait_q   = 1'b0;
    aw_wait_q   = 1'b0;
    w_wait_q    = 1'b0;
  endfunction

  function automatic void step();
    logic [ID_W+ADDR_W+8+3+2+1+4+3-1:0] ar_pay;
    logic [ID_W+ADDR_W+8+3+2+1+4+3-1:0] aw_pay;
    logic [DATA_W+STRB_W:0]             w_pay;
    bit ar_fire;
    bit aw_fire;
    bit w_fire;
    bit r_fire;
    bit b_fire;

    ar_pay = {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot};
    aw_pay = {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot};
    w_pay  = {i_wdata, i_wstrb, i_wlast};

    if ($isunknown({i_arvalid, i_awvalid, i_wvalid, i_rready, i_bready})) begin
      violation("valid or ready from the master is X or Z");
    end

    // Valid held until ready with a stable payload
    if (ar_wait_q && (!i_arvalid || ar_pay !== ar_pay_q)) violation("AR dropped or changed before ready");
    if (aw_wait_q && (!i_awvalid || aw_pay !== aw_pay_q)) violation("AW dropped or changed before ready");
    if (w_wait_q && (!i_wvalid || w_pay !== w_pay_q)) violation("W dropped or changed before ready");

    ar_fire = i_arvalid && arready_s;
    aw_fire = i_awvalid && awready_s;
    w_fire  = i_wvalid && wready_s;
    r_fire  = rvalid_s && i_rready;
    b_fire  = bvalid_s && i_bready;

    ar_wait_q = i_arvalid && !arready_s;
    aw_wait_q = i_awvalid && !awready_s;
    w_wait_q  = i_wvalid && !wready_s;
    ar_pay_q  = ar_pay;
    aw_pay_q  = aw_pay;
    w_pay_q   = w_pay;

    if (ar_fire) accept_ar();
    if (aw_fire) accept_aw();
    if (w_fire) w_q.push_back({i_wdata, i_wstrb, i_wlast});
    match_writes();

    if (r_fire && interleave_pct != 0) retire_r_beat_open();
    else if (r_fire) retire_r_beat();
    if (b_fire) retire_b();

    if ((!rvalid_s || r_fire) && interleave_pct != 0) present_r_open();
    else if (!rvalid_s || r_fire) present_r();
    if (!bvalid_s || b_fire) present_b();

    if (rd_accepted - rd_retired > max_rd_out) max_rd_out = rd_accepted - rd_retired;
    if (wr_accepted - wr_retired > max_wr_out) max_wr_out = wr_accepted - wr_retired;

    arready_s = chance(ar_ready_pct);
    awready_s = chance(aw_ready_pct);
    wready_s  = chance(w_ready_pct);
  endfunction

  function automatic void accept_ar();
    burst_t b;
    int unsigned lat;
    check_addr("AR", i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot);
    rd_count++;
    lat = pick(rd_lat_min, rd_lat_max);
    if (chance(rd_lat_long_pct)) lat = rd_lat_long;
    for (int i = 0; i < lat_range_lo.size(); i++) begin
      if (touches(i_araddr, i_arlen, lat_range_lo[i], lat_range_hi[i])) begin
        lat = lat_range_cycles[i];
        break;
      end
    end
    b.addr   = i_araddr;
    b.id     = i_arid;
    b.len    = i_arlen;
    b.serial = serial_next;
    b.ready  = cycle + 64'(lat);
    b.resp   = RESP_OKAY;
    b.err_beat = '0;
    b.beat_fault = 1'b0;
    if (beat_fault_on && touches(i_araddr, i_arlen, beat_fault_lo, beat_fault_hi) &&
        (beat_fault_count == 0 || beat_fault_used < beat_fault_count)) begin
      b.beat_fault = 1'b1;
      beat_fault_used++;
      err_burst_lo.push_back(i_araddr);
      err_burst_hi.push_back(beat_addr(i_araddr, int'(i_arlen)) | BYTE_MASK);
      err_burst_id.push_back(int'(i_arid));
    end
    if (err_read_nth != 0 && rd_count == err_read_nth) b.resp = err_read_resp;
    if (err_range_on && touches(i_araddr, i_arlen, err_range_lo, err_range_hi)) b.resp = err_range_resp;
    if (b.resp != RESP_OKAY && err_mid_burst && i_arlen != 0) begin
      b.err_beat = 8'(pick(1, int'(i_arlen)));
      r_err_mid++;
    end
    serial_next++;
    rd_accepted++;
    note_error(b);
    rd_q.push_back(b);
  endfunction

  function automatic void accept_aw();
    burst_t b;
    check_addr("AW", i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot);
    b.addr   = i_awaddr;
    b.id     = i_awid;
    b.len    = i_awlen;
    b.serial = serial_next;
    b.ready  = '0;
    b.resp   = RESP_OKAY;
    b.err_beat = '0;
    b.beat_fault = 1'b0;
    if (err_range_on && touches(i_awaddr, i_awlen, err_range_lo, err_range_hi)) b.resp = err_range_resp;
    serial_next++;
    wr_accepted++;
    note_error(b);
    aw_q.push_back(b);
  endfunction

  // Write beats follow the order of the write addresses (no interleaving in
  // AXI4). Data may arrive ahead of its address, so beats wait in w_q.
  function automatic void match_writes();
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
    int unsigned       offset;
    burst_t            b;
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      {data, strb, last} = w_q.pop_front();
      if ($isunknown(strb) || $isunknown(last)) violation("W strobe or last is X or Z");
      if (w_beat == 0) begin
        offset = int'(aw_q[0].addr) & (BYTES - 1);
        for (int i = 0; i < int'(offset); i++) begin
          if (strb[i]) violation($sformatf("W strobe %0d below unaligned start 0x%010h", i, aw_q[0].addr));
        end
      end
      for (int i = 0; i < BYTES; i++) begin
        if (strb[i] && $isunknown(data[8*i+:8])) begin
          violation($sformatf("W data byte %0d strobed with X or Z", i));
        end
      end
      wbeat[{32'(aw_q[0].serial), 32'(w_beat)}] = {data, strb};
      if (last != (w_beat == int'(aw_q[0].len))) begin
        violation($sformatf("WLAST %0d on beat %0d of a burst of %0d", last, w_beat,
                            int'(aw_q[0].len) + 1));
      end
      if (w_beat == int'(aw_q[0].len)) begin
        b = aw_q.pop_front();
        b.ready = cycle + 64'(pick(b_lat_min, b_lat_max));
        b_q.push_back(b);
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
  endfunction

  // Choose among the IDs whose oldest burst is ready: at random when
  // reordering, else the oldest overall, or the oldest ready one when a
  // latency range is set.
  function automatic int find_ready(ref burst_t q[$]);
    int candidates[$];
    bit seen[int unsigned];
    for (int i = 0; i < q.size(); i++) begin
      if (seen.exists(int'(q[i].id))) continue;
      seen[int'(q[i].id)] = 1'b1;
      if (q[i].ready <= cycle) begin
        candidates.push_back(i);
        if (!reorder) break;
      end else if (!reorder && lat_range_lo.size() == 0) begin
        break;
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic void present_r();
    int idx;
    addr_t a;
    rvalid_s = 1'b0;
    rlast_s  = 1'b0;
    if (!r_active) begin
      idx = find_ready(rd_q);
      if (idx < 0) return;
      r_cur = rd_q[idx];
      rd_q.delete(idx);
      r_active = 1'b1;
      r_beat = 0;
    end
    if (r_beat != 0 && chance(r_bubble_pct)) return;
    a = beat_addr(r_cur.addr, r_beat);
    for (int i = 0; i < BYTES; i++) rdata_s[8*i+:8] = fetch_byte(a + addr_t'(i));
    rvalid_s = 1'b1;
    rid_s    = r_cur.id;
    rresp_s  = beat_resp(r_cur, r_beat);
    rlast_s  = (r_beat == int'(r_cur.len));
  endfunction

  // An error burst answers OKAY on the beats before its first error beat
  function automatic logic [1:0] beat_resp(input burst_t b, input int unsigned beat);
    addr_t a;
    if (b.beat_fault) begin
      a = beat_addr(b.addr, beat);
      if (a <= beat_fault_hi && a + addr_t'(BYTES - 1) >= beat_fault_lo) return beat_fault_resp;
    end
    if (beat < int'(b.err_beat)) return RESP_OKAY;
    return b.resp;
  endfunction

  // Oldest burst of one ID, if it is ready
  function automatic int oldest_ready(input int id);
    foreach (rd_q[i]) begin
      if (int'(rd_q[i].id) != id) continue;
      return (rd_q[i].ready <= cycle) ? i : -1;
    end
    return -1;
  endfunction

  // Interleaved read data: each ID has at most one open burst, whose beats
  // go in order. At each beat the model stays on the last ID or, by chance,
  // moves to another ID with an open or ready burst.
  function automatic void present_r_open();
    int    ids[$];
    int    others[$];
    int    id;
    int    idx;
    bit    mid;
    addr_t a;
    rvalid_s = 1'b0;
    rlast_s  = 1'b0;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (r_open[i] || oldest_ready(i) >= 0) begin
        ids.push_back(i);
        if (i != r_last_id) others.push_back(i);
      end
    end
    if (ids.size() == 0) return;
    if (r_last_id >= 0 && r_open[r_last_id] && (others.size() == 0 || !chance(interleave_pct))) begin
      id = r_last_id;
    end else if (others.size() != 0) begin
      id = others[$urandom_range(others.size() - 1, 0)];
    end else begin
      id = ids[0];
    end
    if (!r_open[id]) begin
      idx = oldest_ready(id);
      r_open_b[id]    = rd_q[idx];
      r_open_beat[id] = 0;
      r_open[id]      = 1'b1;
      rd_q.delete(idx);
    end
    if (r_open_beat[id] != 0 && chance(r_bubble_pct)) return;

    mid = 1'b0;
    for (int i = 0; i < NUM_IDS; i++) if (i != id && r_open[i] && r_open_beat[i] != 0) mid = 1'b1;
    if (mid) r_interleaved++;
    if (ids.size() > 1) r_shared++;
    r_last_id = id;

    a = beat_addr(r_open_b[id].addr, r_open_beat[id]);
    for (int i = 0; i < BYTES; i++) rdata_s[8*i+:8] = fetch_byte(a + addr_t'(i));
    rvalid_s = 1'b1;
    rid_s    = r_open_b[id].id;
    rresp_s  = beat_resp(r_open_b[id], r_open_beat[id]);
    rlast_s  = (r_open_beat[id] == int'(r_open_b[id].len));
  endfunction

  function automatic void retire_r_beat_open();
    int id;
    id = int'(rid_s);
    if (r_open_beat[id] == int'(r_open_b[id].len)) begin
      retire(r_open_b[id].serial);
      rd_retired++;
      if (r_open_b[id].resp != RESP_OKAY) rd_err_sent++;
      r_open[id] = 1'b0;
    end else begin
      r_open_beat[id]++;
    end
  endfunction

  function automatic void retire_r_beat();
    if (r_beat == int'(r_cur.len)) begin
      retire(r_cur.serial);
      rd_retired++;
      if (r_cur.resp != RESP_OKAY) rd_err_sent++;
      r_active = 1'b0;
    end else begin
      r_beat++;
    end
  endfunction

  function automatic void present_b();
    int idx;
    bvalid_s = 1'b0;
    idx = find_ready(b_q);
    if (idx < 0) return;
    bvalid_s = 1'b1;
    bid_s    = b_q[idx].id;
    bresp_s  = b_q[idx].resp;
    // Keep the presented burst at the front so that retire_b finds it
    if (idx != 0) begin
      burst_t b;
      b = b_q[idx];
      b_q.delete(idx);
      b_q.push_front(b);
    end
  endfunction

  // The write reaches memory when its response is taken. An error response
  // leaves memory unchanged.
  function automatic void retire_b();
    burst_t b;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    addr_t a;
    longint key;
    b = b_q.pop_front();
    for (int beat = 0; beat <= int'(b.len); beat++) begin
      key = {32'(b.serial), 32'(beat)};
      {data, strb} = wbeat[key];
      wbeat.delete(key);
      if (b.resp != RESP_OKAY) continue;
      a = beat_addr(b.addr, beat);
      for (int i = 0; i < BYTES; i++) begin
        if (strb[i]) mem[a + addr_t'(i)] = data[8*i+:8];
      end
    end
    if (b.resp != RESP_OKAY) wr_err_sent++;
    retire(b.serial);
    wr_retired++;
  endfunction

  function automatic void retire(input logic [31:0] serial);
    if (retired.exists(int'(serial))) violation($sformatf("burst %0d retired twice", serial));
    retired[int'(serial)] = 1'b1;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
