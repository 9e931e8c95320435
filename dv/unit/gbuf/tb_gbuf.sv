// ============================================================================
// tb_gbuf.sv  Unit testbench of the global buffer
// ============================================================================
module tb_gbuf;
  import cpr_pkg::*;

  // verilog_format: off
  localparam int NUM_WRITERS = GB_WR_PORTS;
  localparam int NUM_READERS = GB_RD_PORTS;
  localparam int NUM_PORTS   = NUM_WRITERS + NUM_READERS;
  localparam int QUEUE_DEPTH = 2;
  localparam int WAIT_BOUND  = NUM_PORTS - 1;
  localparam int RD_LATENCY  = GB_RD_LATENCY;
  localparam int WR_LATENCY  = 1;
  localparam int DRAIN_LIMIT = 2000;
  localparam int MAX_ERRORS  = 10;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================
  logic                         clk;
  logic                         rst_n;
  gb_rd_req_t [NUM_READERS-1:0] rd_req;
  logic       [NUM_READERS-1:0] rd_ready;
  gb_rd_rsp_t [NUM_READERS-1:0] rd_rsp;
  gb_wr_req_t [NUM_WRITERS-1:0] wr_req;
  logic       [NUM_WRITERS-1:0] wr_ready;
  logic       [NUM_WRITERS-1:0] wr_done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  cpr_gbuf u_dut (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_rd_req  (rd_req),
    .o_rd_ready(rd_ready),
    .o_rd_rsp  (rd_rsp),
    .i_wr_req  (wr_req),
    .o_wr_ready(wr_ready),
    .o_wr_done (wr_done)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  typedef enum int {
    PH_IDLE,
    PH_WINDOW,
    PH_FULL,
    PH_HOTSPOT,
    PH_SWEEP,
    PH_DIRECTED
  } phase_e;

  typedef struct {
    gaddr_t addr;
    word_t  data;
    int     head_cycle;
  } entry_t;

  typedef struct {
    int     cycle;
    gaddr_t addr;
    word_t  data;
    bit     known;
  } expect_t;

  // Traffic shape, rates in percent
  phase_e phase;
  int     rate;
  int     write_share;
  int     hot_bank;
  gaddr_t window_base;
  int     window_size;

  // Reset cycles still to drive
  int rst_hold;
  int cycle_limit;

  int cycle;
  bit rst_prev;
  int errors;

  entry_t  port_q   [  NUM_PORTS] [$];
  expect_t rsp_q    [NUM_READERS] [$];
  int      done_q   [NUM_WRITERS] [$];
  word_t   mem_model[    gaddr_t];

  int reads_checked;
  int reads_unknown;
  int writes_done;
  int worst_wait;
  int wait_hist     [int];

  // Records for the directed checks
  int    last_accept[  NUM_PORTS];
  int    last_retire[  NUM_PORTS];
  word_t last_rdata [NUM_READERS];

  // Directed requests waiting to be issued
  bit     dir_fire[NUM_PORTS];
  gaddr_t dir_addr[NUM_PORTS];
  word_t  dir_data[NUM_PORTS];

  // Sweep pointers
  gaddr_t sweep_addr[NUM_PORTS];

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Bank of a word address, written independently of the package function
  function automatic int bank_of(gaddr_t addr);
    int unsigned a;
    a = int'(addr);
    return int'((a % NUM_BANKS) ^ ((a / NUM_BANKS) % NUM_BANKS));
  endfunction

  function automatic word_t random_word();
    word_t w;
    for (int i = 0; i < WORD_W / 32; i++) begin
      w[i*32+:32] = $urandom;
    end
    return w;
  endfunction

  // An address in the given bank, upper part from a small set of rows
  function automatic gaddr_t hot_addr(int bank, int rows);
    int unsigned upper;
    upper = $urandom_range(rows - 1, 0);
    upper = (upper * 37 + 5) % (GBUF_WORDS / NUM_BANKS);
    return gaddr_t'(upper * NUM_BANKS + (bank ^ (upper % NUM_BANKS)));
  endfunction

  function automatic bit is_write(int k);
    return k < int'(NUM_WRITERS);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("[cycle %0d] %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit model_idle();
    for (int k = 0; k < NUM_PORTS; k++) begin
      if (port_q[k].size() != 0) return 1'b0;
    end
    for (int r = 0; r < NUM_READERS; r++) begin
      if (rsp_q[r].size() != 0) return 1'b0;
    end
    for (int w = 0; w < NUM_WRITERS; w++) begin
      if (done_q[w].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit any_request();
    for (int k = 0; k < NUM_PORTS; k++) begin
      if (port_valid(k)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit port_valid(int k);
    return is_write(k) ? wr_req[k].valid : rd_req[k-NUM_WRITERS].valid;
  endfunction

  function automatic bit port_ready(int k);
    return is_write(k) ? wr_ready[k] : rd_ready[k-NUM_WRITERS];
  endfunction

  function automatic gaddr_t port_addr(int k);
    return is_write(k) ? wr_req[k].addr : rd_req[k-NUM_WRITERS].addr;
  endfunction

  // ==========================================================================
  // Stimulus generation
  // ==========================================================================
  task automatic next_request(input int k, output bit valid, output gaddr_t addr,
                              output word_t data);
    int share;
    share = is_write(k) ? write_share : 100;
    valid = 1'b0;
    addr  = '0;
    data  = random_word();
    case (phase)
      PH_WINDOW: begin
        valid = ($urandom_range(99, 0) < rate) && ($urandom_range(99, 0) < share);
        addr  = gaddr_t'((int'(window_base) + $urandom_range(window_size - 1, 0)) % GBUF_WORDS);
      end
      PH_FULL: begin
        valid = ($urandom_range(99, 0) < rate) && ($urandom_range(99, 0) < share);
        addr  = gaddr_t'($urandom_range(GBUF_WORDS - 1, 0));
      end
      PH_HOTSPOT: begin
        valid = ($urandom_range(99, 0) < rate);
        addr  = hot_addr(hot_bank, 6);
      end
      PH_SWEEP: begin
        valid         = ($urandom_range(99, 0) < rate);
        addr          = sweep_addr[k];
        sweep_addr[k] = sweep_addr[k] + gaddr_t'(1);
      end
      PH_DIRECTED: begin
        if (dir_fire[k]) begin
          valid       = 1'b1;
          addr        = dir_addr[k];
          data        = dir_data[k];
          dir_fire[k] = 1'b0;
        end
      end
      default: begin
      end
    endcase
  endtask

  // ==========================================================================
  // Reference model and checks
  // ==========================================================================
  // The model keeps its own copy of every port queue and arbitrates each bank
  // by the specified rule (oldest head first, ties to the lower arbitration
  // index, write ports before read ports). It predicts the cycle of every
  // grant, read response and write completion, and the data of every read
  // from a memory that it updates in grant order.
  //
  // The model is sequential code inside one clocked process, so its own
  // variables take blocking assignments. Device inputs take nonblocking ones.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit     accept[NUM_PORTS];
    bit     valid;
    gaddr_t addr;
    word_t  data;

    if (cycle > cycle_limit) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    if (!rst_n) begin
      // Outputs are cleared from the second reset cycle on
      if (!rst_prev) begin
        if (rd_ready != '0 || wr_ready != '0) fail("ready during reset");
        if (wr_done != '0) fail("write done during reset");
        for (int r = 0; r < NUM_READERS; r++) begin
          if (rd_rsp[r].valid) fail($sformatf("read %0d response during reset", r));
        end
      end
      // Requests in flight are dropped, but writes granted before reset are
      // already in the memory model, as they reach the RAM.
      for (int k = 0; k < NUM_PORTS; k++) port_q[k].delete();
      for (int r = 0; r < NUM_READERS; r++) rsp_q[r].delete();
      for (int w = 0; w < NUM_WRITERS; w++) done_q[w].delete();
    end else begin
      // Ready
      for (int k = 0; k < NUM_PORTS; k++) begin
        bit exp_ready;
        exp_ready = rst_prev && (port_q[k].size() < QUEUE_DEPTH);
        if (port_ready(k) !== exp_ready) begin
          fail($sformatf("port %0d ready %b, expected %b", k, port_ready(k), exp_ready));
        end
      end

      // Read responses
      for (int r = 0; r < NUM_READERS; r++) begin
        bit due;
        due = rsp_q[r].size() != 0 && rsp_q[r][0].cycle == cycle;
        if (rd_rsp[r].valid !== due) begin
          fail($sformatf("read %0d response valid %b, expected %b", r, rd_rsp[r].valid, due));
        end
        if (due) begin
          expect_t e;
          e = rsp_q[r].pop_front();
          if (e.known) begin
            reads_checked++;
            if (rd_rsp[r].data !== e.data) begin
              fail($sformatf(
                   "read %0d addr %0h data %h, expected %h", r, e.addr, rd_rsp[r].data, e.data));
            end
          end else begin
            reads_unknown++;
          end
          last_retire[NUM_WRITERS+r] = cycle;
          last_rdata[r]              = rd_rsp[r].data;
        end
      end

      // Write completions
      for (int w = 0; w < NUM_WRITERS; w++) begin
        bit due;
        due = done_q[w].size() != 0 && done_q[w][0] == cycle;
        if (wr_done[w] !== due) begin
          fail($sformatf("write %0d done %b, expected %b", w, wr_done[w], due));
        end
        if (due) begin
          void'(done_q[w].pop_front());
          writes_done++;
          last_retire[w] = cycle;
        end
      end

      // Arbitration, one grant per bank to the oldest head
      for (int b = 0; b < NUM_BANKS; b++) begin
        int winner;
        winner = -1;
        for (int k = 0; k < NUM_PORTS; k++) begin
          // A head promoted earlier in this loop competes from the next cycle
          if (port_q[k].size() != 0 && port_q[k][0].head_cycle <= cycle && bank_of(
                  port_q[k][0].addr
              ) == b) begin
            if (winner < 0 || port_q[k][0].head_cycle < port_q[winner][0].head_cycle) begin
              winner = k;
            end
          end
        end
        if (winner >= 0) begin
          entry_t e;
          int     waited;
          e      = port_q[winner].pop_front();
          waited = cycle - e.head_cycle;
          if (waited > worst_wait) worst_wait = waited;
          if (waited > WAIT_BOUND || waited < 0) begin
            fail($sformatf("port %0d waited %0d cycles", winner, waited));
          end else begin
            wait_hist[waited]++;
          end
          if (port_q[winner].size() != 0) begin
            port_q[winner][0].head_cycle = cycle + 1;
          end
          if (is_write(winner)) begin
            mem_model[e.addr] = e.data;
            done_q[winner].push_back(cycle + WR_LATENCY);
          end else begin
            expect_t x;
            x.cycle = cycle + RD_LATENCY;
            x.addr  = e.addr;
            x.known = mem_model.exists(e.addr);
            x.data  = x.known ? mem_model[e.addr] : '0;
            rsp_q[winner-NUM_WRITERS].push_back(x);
          end
        end
      end

      // Acceptance
      for (int k = 0; k < NUM_PORTS; k++) begin
        accept[k] = port_valid(k) && port_ready(k);
        if (accept[k]) begin
          entry_t e;
          e.addr       = port_addr(k);
          e.data       = is_write(k) ? wr_req[k].data : '0;
          e.head_cycle = (port_q[k].size() == 0) ? cycle + 1 : -1;
          port_q[k].push_back(e);
          last_accept[k] = cycle;
        end
      end
    end

    // Next requests, held until accepted
    if (rst_hold > 0) begin
      rst_n <= 1'b0;
      rst_hold--;
      for (int r = 0; r < NUM_READERS; r++) rd_req[r].valid <= 1'b0;
      for (int w = 0; w < NUM_WRITERS; w++) wr_req[w].valid <= 1'b0;
    end else begin
      rst_n <= 1'b1;
      for (int k = 0; k < NUM_PORTS; k++) begin
        if (!port_valid(k) || (rst_n && accept[k])) begin
          next_request(k, valid, addr, data);
          if (is_write(k)) begin
            wr_req[k].valid <= valid;
            wr_req[k].addr  <= valid ? addr : 'x;
            wr_req[k].data  <= valid ? data : 'x;
          end else begin
            rd_req[k-NUM_WRITERS].valid <= valid;
            rd_req[k-NUM_WRITERS].addr  <= valid ? addr : 'x;
          end
        end
      end
    end

    rst_prev <= rst_n;
    cycle    <= cycle + 1;
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    int start;
    start = cycle;
    phase = PH_IDLE;
    do begin
      @(negedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        $fatal(1, "drain did not finish in %0d cycles", DRAIN_LIMIT);
      end
    end while (!model_idle() || any_request());
    wait_cycles(4);
  endtask

  task automatic reset_pulse(int n);
    rst_hold = n;
    wait_cycles(n + 2);
  endtask

  task automatic random_phase(phase_e ph, int cycles, int pct, int wshare);
    phase       = ph;
    rate        = pct;
    write_share = wshare;
    window_base = gaddr_t'($urandom_range(GBUF_WORDS - 1, 0));
    window_size = $urandom_range(128, 24);
    wait_cycles(cycles);
  endtask

  // Fire one directed request on each port named in the mask
  task automatic fire(logic [NUM_PORTS-1:0] mask);
    phase = PH_DIRECTED;
    for (int k = 0; k < NUM_PORTS; k++) begin
      if (mask[k]) dir_fire[k] = 1'b1;
    end
    wait_cycles(1);
  endtask

  // Same address, write and read accepted in one cycle: the write wins the
  // tie, so the read returns the new word.
  task automatic directed_same_cycle();
    for (int w = 0; w < NUM_WRITERS; w++) begin
      for (int r = 0; r < NUM_READERS; r++) begin
        gaddr_t a;
        word_t  old_word;
        word_t  new_word;
        a        = gaddr_t'($urandom_range(GBUF_WORDS - 1, 0));
        old_word = random_word();
        new_word = random_word();

        dir_addr[w] = a;
        dir_data[w] = old_word;
        fire(NUM_PORTS'(1) << w);
        drain();

        dir_addr[w]             = a;
        dir_data[w]             = new_word;
        dir_addr[NUM_WRITERS+r] = a;
        fire((NUM_PORTS'(1) << w) | (NUM_PORTS'(1) << (NUM_WRITERS + r)));
        drain();
        if (last_rdata[r] !== new_word) begin
          fail($sformatf(
               "same cycle: read %0d returned %h, expected new word %h", r, last_rdata[r], new_word
               ));
        end
        if (last_accept[w] != last_accept[NUM_WRITERS+r]) begin
          fail("same cycle: requests not accepted together");
        end

        // Read one cycle ahead of the write sees the old word
        dir_addr[NUM_WRITERS+r] = a;
        fire(NUM_PORTS'(1) << (NUM_WRITERS + r));
        dir_addr[w] = a;
        dir_data[w] = old_word;
        fire(NUM_PORTS'(1) << w);
        drain();
        if (last_rdata[r] !== new_word) begin
          fail($sformatf("read ahead: read %0d returned %h, expected %h", r, last_rdata[r], new_word
               ));
        end
      end
    end
  endtask

  // Every port on one bank in one cycle: grants follow the arbitration
  // index, so port k waits exactly k cycles and the last one the bound.
  task automatic directed_all_on_one_bank();
    int bank;
    bank = $urandom_range(NUM_BANKS - 1, 0);
    for (int k = 0; k < NUM_PORTS; k++) begin
      dir_addr[k] = hot_addr(bank, 64);
      dir_data[k] = random_word();
    end
    fire('1);
    drain();
    for (int k = 0; k < NUM_PORTS; k++) begin
      int latency;
      int expected;
      latency  = last_retire[k] - last_accept[k];
      expected = 1 + k + (is_write(k) ? WR_LATENCY : RD_LATENCY);
      if (latency != expected) begin
        fail($sformatf(
             "one bank: port %0d retired after %0d cycles, expected %0d", k, latency, expected));
      end
    end
  endtask

  // A lone read on an idle buffer returns RD_LATENCY cycles after its
  // grant, which is the cycle after it was accepted.
  task automatic directed_idle_latency();
    for (int r = 0; r < NUM_READERS; r++) begin
      dir_addr[NUM_WRITERS+r] = gaddr_t'($urandom_range(GBUF_WORDS - 1, 0));
      fire(NUM_PORTS'(1) << (NUM_WRITERS + r));
      drain();
      if (last_retire[NUM_WRITERS+r] - last_accept[NUM_WRITERS+r] != 1 + RD_LATENCY) begin
        fail($sformatf(
             "idle read %0d latency %0d", r, last_retire[NUM_WRITERS+r] - last_accept[NUM_WRITERS+r]
             ));
      end
    end
  endtask

  initial begin
    int rounds;
    rst_n         = 1'b0;
    rst_prev      = 1'b0;
    rst_hold      = 4;
    cycle_limit   = 40000;
    rd_req        = '0;
    wr_req        = '0;
    cycle         = 0;
    errors        = 0;
    phase         = PH_IDLE;
    rate          = 0;
    write_share   = 0;
    hot_bank      = 0;
    window_base   = '0;
    window_size   = 1;
    worst_wait    = 0;
    reads_checked = 0;
    reads_unknown = 0;
    writes_done   = 0;
    for (int i = 0; i <= WAIT_BOUND; i++) wait_hist[i] = 0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      dir_fire[k]    = 1'b0;
      last_accept[k] = 0;
      last_retire[k] = 0;
      sweep_addr[k]  = gaddr_t'(k * 97);
    end
    wait_cycles(8);

    // Directed
    directed_idle_latency();
    directed_same_cycle();
    directed_all_on_one_bank();
    if (worst_wait != WAIT_BOUND) begin
      fail($sformatf("worst wait %0d after the one-bank test, expected %0d", worst_wait, WAIT_BOUND
           ));
    end

    // Random traffic on all ports
    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 16;
    end
    cycle_limit = cycle + 6000 * (rounds + 1);
    for (int round = 0; round < rounds; round++) begin
      random_phase(PH_WINDOW, 1500, 60 + 8 * round, 70);
      hot_bank = $urandom_range(NUM_BANKS - 1, 0);
      random_phase(PH_HOTSPOT, 200, 100, 100);
      random_phase(PH_FULL, 600, 90, 50);
      random_phase(PH_WINDOW, 800, 100, 50);
      hot_bank = $urandom_range(NUM_BANKS - 1, 0);
      random_phase(PH_HOTSPOT, 150, 40, 100);
      random_phase(PH_SWEEP, 500, 100, 100);
      if (round == 2) begin
        // Reset in the middle of traffic
        reset_pulse(3);
      end
    end
    drain();

    if (reads_checked < 1000) begin
      fail($sformatf("only %0d reads had known data", reads_checked));
    end
    if (errors != 0) begin
      $fatal(1, "tb_gbuf failed with %0d errors", errors);
    end
    $display("wait histogram (cycles at head before grant):");
    for (int i = 0; i <= WAIT_BOUND; i++) begin
      $display("  %2d: %0d", i, wait_hist[i]);
    end
    $display(
        "PASS tb_gbuf: %0d transactions (%0d reads checked, %0d reads of unwritten words, %0d writes done), worst wait %0d cycles (bound %0d), %0d cycles",
        reads_checked + reads_unknown + writes_done, reads_checked, reads_unknown, writes_done,
        worst_wait, WAIT_BOUND, cycle);
    $finish;
  end

endmodule
