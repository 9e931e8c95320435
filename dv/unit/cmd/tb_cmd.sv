// ============================================================================
// tb_cmd.sv  Command processor test with ring, fetch and engine models
// ============================================================================

module tb_cmd;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cmd_ref_pkg::*;
  import cmd_gen_pkg::*;

  localparam int unsigned BEATS = CMD_W / WORD_W;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned NUM_ENG = 2 + NUM_CORES;  // DMA, TMU, cores

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  ring_cfg_t                                  ring_cfg        [NUM_RINGS];
  ring_status_t                               ring_status     [NUM_RINGS];
  logic         [              NUM_RINGS-1:0] ptr_load;
  logic         [             RING_PTR_W-1:0] ptr_value;
  logic                                       host_abort;
  logic         [              NUM_RINGS-1:0] job_done;
  logic                                       fence_irq;
  logic                                       err_valid;
  err_entry_t                                 err_entry;
  fetch_req_t                                 fetch_req;
  logic                                       fetch_req_ready;
  fetch_rsp_t                                 fetch_rsp;
  logic                                       dma_valid;
  dma_issue_t                                 dma_issue;
  logic                                       dma_ready;
  tag_event_t                                 dma_release;
  tag_event_t                                 dma_complete;
  axi_err_t                                   dma_err;
  logic                                       core_valid      [NUM_CORES];
  core_issue_t                                core_issue      [NUM_CORES];
  logic                                       core_ready      [NUM_CORES];
  tag_event_t                                 core_release    [NUM_CORES];
  tag_event_t                                 core_complete   [NUM_CORES];
  logic                                       tmu_valid;
  tmu_issue_t                                 tmu_issue;
  logic                                       tmu_ready;
  tag_event_t                                 tmu_release;
  tag_event_t                                 tmu_complete;
  logic                                       abort;
  logic                                       abort_done;
  logic                                       sync_out_req;
  logic         [              SYNC_ID_W-1:0] sync_out_id;
  logic         [            SYNC_PEER_W-1:0] sync_out_peer;
  logic                                       sync_out_ack;
  logic                                       sync_in_req;
  logic         [              SYNC_ID_W-1:0] sync_in_id;
  logic                                       sync_in_ack;
  logic         [NUM_SYNC_IDS*SYNC_CNT_W-1:0] sync_count;
  logic                                       sync_out_empty;
  logic                                       sync_wr_valid;
  logic         [              SYNC_ID_W-1:0] sync_wr_id;
  logic         [             SYNC_CNT_W-1:0] sync_wr_data;
  logic                                       busy;
  logic                                       stall;

  always #1 clk = ~clk;

  // Ring 1 pointer load raised in the cycle of a drop of ring 0 at issue
  bit                       echo_drop;
  logic     [NUM_RINGS-1:0] ptr_echo;
  logic     [NUM_RINGS-1:0] ptr_load_port;

  assign ptr_echo      = NUM_RINGS'((echo_drop && dut.drop_valid && dut.drop_ring == '0) ? 2 : 0);
  assign ptr_load_port = ptr_load | ptr_echo;

  cpr_cmd dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_ring_cfg        (ring_cfg),
    .o_ring_status     (ring_status),
    .i_ring_ptr_load   (ptr_load_port),
    .i_ring_ptr_value  (ptr_value),
    .i_host_abort      (host_abort),
    .o_job_done        (job_done),
    .o_fence_irq       (fence_irq),
    .o_err_valid       (err_valid),
    .o_err_entry       (err_entry),
    .o_fetch_req       (fetch_req),
    .i_fetch_req_ready (fetch_req_ready),
    .i_fetch_rsp       (fetch_rsp),
    .o_dma_issue_valid (dma_valid),
    .o_dma_issue       (dma_issue),
    .i_dma_issue_ready (dma_ready),
    .i_dma_release     (dma_release),
    .i_dma_complete    (dma_complete),
    .i_dma_err         (dma_err),
    .o_core_issue_valid(core_valid),
    .o_core_issue      (core_issue),
    .i_core_issue_ready(core_ready),
    .i_core_release    (core_release),
    .i_core_complete   (core_complete),
    .o_tmu_issue_valid (tmu_valid),
    .o_tmu_issue       (tmu_issue),
    .i_tmu_issue_ready (tmu_ready),
    .i_tmu_release     (tmu_release),
    .i_tmu_complete    (tmu_complete),
    .o_abort           (abort),
    .o_abort_done      (abort_done),
    .o_sync_out_req    (sync_out_req),
    .o_sync_out_id     (sync_out_id),
    .o_sync_out_peer   (sync_out_peer),
    .i_sync_out_ack    (sync_out_ack),
    .i_sync_in_req     (sync_in_req),
    .i_sync_in_id      (sync_in_id),
    .o_sync_in_ack     (sync_in_ack),
    .o_sync_count      (sync_count),
    .o_sync_out_empty  (sync_out_empty),
    .i_sync_wr_valid   (sync_wr_valid),
    .i_sync_wr_id      (sync_wr_id),
    .i_sync_wr_data    (sync_wr_data),
    .o_busy            (busy),
    .o_stall           (stall)
  );

  // ==========================================================================
  // Peeks into the fetcher and the issue stage
  // ==========================================================================
  // Every monitor and test reads the internals of these two blocks through
  // the names below, so that a change of their RTL is mended here alone.
  logic [RING_PTR_W-1:0] fetcher_ptr [NUM_RINGS];
  logic                  issue_discard;
  logic                  issue_aborting;
  logic                  issue_malformed;
  logic                  issue_unsupported;
  logic                  issue_start_job;
  logic                  issue_drop_job;
  logic                  issue_tags_idle;
  logic [RING_PTR_W-1:0] issue_next_index;
  logic                  issue_sb_empty;
  logic                  issue_held_log;  // a held fetch error logged at this JOB
  logic                  held_ferr;  // fetch error of a job not started, held at issue
  logic [    RING_W-1:0] held_ferr_ring;
  logic [RING_PTR_W-1:0] held_ferr_index;
  logic                  ferr_offered;  // fetch error offered to issue
  logic                  ferr_taken;
  logic [    RING_W-1:0] ferr_offered_ring;
  logic [RING_PTR_W-1:0] ferr_offered_index;
  logic [ NUM_RINGS-1:0] issue_ring_move;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_fetcher_ptr
    assign fetcher_ptr[r] = dut.u_fetch.ptr_r[r];
  end
  assign issue_discard      = dut.u_issue.discard_r;
  assign issue_aborting     = dut.u_issue.abort_r;
  assign issue_malformed    = dut.u_issue.i_malformed;
  assign issue_unsupported  = dut.u_issue.i_unsupported;
  assign issue_start_job    = dut.u_issue.start_job;
  assign issue_drop_job     = dut.u_issue.drop_job;
  assign issue_tags_idle    = dut.u_issue.tags_idle;
  assign issue_next_index   = dut.u_issue.next_index_r;
  assign issue_sb_empty     = dut.u_issue.u_sb.o_empty;
  assign issue_held_log     = dut.u_issue.poison_log;
  assign held_ferr          = dut.u_issue.poison_r;
  assign held_ferr_ring     = dut.u_issue.poison_entry_r.ring;
  assign held_ferr_index    = dut.u_issue.poison_entry_r.cmd_index;
  assign ferr_offered       = dut.u_issue.i_ferr_valid;
  assign ferr_taken         = dut.u_issue.o_ferr_ready;
  assign ferr_offered_ring  = dut.u_issue.i_ferr_entry.ring;
  assign ferr_offered_index = dut.u_issue.i_ferr_entry.cmd_index;
  assign issue_ring_move    = dut.ring_move;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int unsigned errors;
  int unsigned cycle;
  logic        abort_q;
  int unsigned issued_total;

  task automatic fail(string what);
    errors++;
    if (errors < 100) $display("ERROR %0t: %s", $time, what);
  endtask

  // Every engine command carries a unique id (DMA sys_addr_lo, TMATMUL
  // bias_arg with bias off, TMU source strides with counts of one)
  typedef struct {
    int ring;
    int job;        // global job number
    int pos;        // position in the job
    int fence_pos;  // position of the last FENCE before it, or -1
    int index;      // ring pointer value
    bit stale;
    bit pushed;
    bit started;
    bit completed;
  } cmd_info_t;

  cmd_info_t info[int unsigned];
  int unsigned next_id;

  // Jobs
  typedef struct {
    int          ring;
    int          start;
    int          length;
    bit          irq;
    int unsigned ids[$];
    int          fence_irqs;
  } job_t;

  job_t jobs[$];

  int unsigned expect_jobs_done[NUM_RINGS];
  int unsigned expect_job_irqs;
  int unsigned seen_job_irqs;
  int unsigned expect_fence_irqs;
  int unsigned seen_fence_irqs;
  err_entry_t expect_errs[$];
  err_entry_t seen_errs[$];
  int job_order[$];  // ring of each job start seen
  int job_starts[$];  // job number of each job start seen

  // Ring memory and pointers kept by the host model
  cmd_t ring_mem[NUM_RINGS][int];
  int unsigned host_tail[NUM_RINGS];
  int unsigned err_slot_count[NUM_RINGS][int];  // fetch errors to inject
  axi_resp_e   err_slot_resp [NUM_RINGS][int];  // their response, if not ferr_resp
  bit          rnd_on;  // the random fetch error test runs
  bit          rnd_trace;  // +ferr_trace prints its events

  function automatic int ring_size(int r);
    return 1 << ring_cfg[r].size_log2;
  endfunction

  // ==========================================================================
  // Command builders
  // ==========================================================================
  function automatic cmd_t build_dma(int unsigned id, bit store);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h02);
    put(c, 0, 8, 1, store);
    put(c, 1, 0, 32, id);
    put(c, 3, 0, 16, pick(0, GBUF_WORDS - 64));
    put(c, 4, 0, 16, pick(1, 4 * WORD_BYTES));
    put(c, 5, 0, 16, pick(1, 3));
    put(c, 5, 16, 16, 1);
    put(c, 8, 0, 16, 4);
    return c;
  endfunction

  function automatic cmd_t build_tmatmul(int unsigned id);
    cmd_t     c;
    verdict_t v;
    do begin
      c = gen_tmatmul();
      put(c, 0, 8, 1, pick(0, NUM_CORES - 1));
      put(c, 0, 9, 4, 0);  // one segment, zero init
      put(c, 1, 13, 3, 0);  // no function
      put(c, 1, 24, 8, 0);  // no post-processing
      put(c, 7, 14, 2, 0);  // no rotary
      for (int d = 9; d <= 12; d++) put(c, d, 0, 32, 0);
      put(c, 15, 0, 32, 0);
      put(c, 14, 0, 32, 0);
      put(c, 13, 0, 32, id);
      v = check(c, 0);
    end while (v.malformed || v.unsupported);
    return c;
  endfunction

  function automatic bit engine_opcode(logic [7:0] opcode);
    return opcode == 8'h02 || opcode == 8'h03 || opcode == 8'h06;
  endfunction

  function automatic int unsigned cmd_id(cmd_t c);
    if (c[7:0] == 8'h02) return int'(fld(c, 1, 0, 32));
    if (c[7:0] == 8'h06) return int'(fld(c, 4, 0, 32));
    return int'(fld(c, 13, 0, 32));
  endfunction

  // One-word DMA transfer at a gbuf word, or one word in each of count
  // regions from there
  function automatic cmd_t build_dma_at(int unsigned id, bit store, int unsigned addr,
                                        int unsigned count = 1);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h02);
    put(c, 0, 8, 1, store);
    put(c, 1, 0, 32, id);
    put(c, 3, 0, 16, addr);
    put(c, 4, 0, 16, WORD_BYTES);
    put(c, 5, 0, 16, count);
    put(c, 5, 16, 16, 1);
    put(c, 8, 0, 16, REGION_WORDS);
    return c;
  endfunction

  // TMATMUL with M = N = K = 1: both inputs at in_addr, the output at out_addr
  function automatic cmd_t build_mm_at(int unsigned id, int core, int unsigned in_addr,
                                       int unsigned out_addr);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h03);
    put(c, 0, 8, 1, core);
    put(c, 1, 0, 13, 1);
    put(c, 1, 16, 8, 1);
    put(c, 2, 0, 16, in_addr);
    put(c, 7, 0, 13, 1);
    put(c, 7, 16, 16, in_addr + 2);
    put(c, 8, 0, 16, out_addr);
    put(c, 13, 0, 32, id);
    return c;
  endfunction

  // TMU copy (kind 0) or append (kind 2) of one row
  function automatic cmd_t build_tmu_at(int unsigned id, int kind, int unsigned src_addr,
                                        int unsigned dst_addr);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h06);
    put(c, 0, 8, 2, kind);
    put(c, 1, 0, 16, src_addr);
    put(c, 1, 21, 6, 1);
    put(c, 2, 0, 16, dst_addr);
    put(c, 3, 0, 16, 1);
    put(c, 3, 16, 16, 1);
    put(c, 4, 0, 32, id);
    return c;
  endfunction

  // TMU copy between random gbuf words. Source and destination words that
  // meet make the command malformed, so such a pair is drawn again.
  function automatic cmd_t build_tmu(int unsigned id);
    cmd_t     c;
    verdict_t v;
    do begin
      c = build_tmu_at(id, chance(70) ? 0 : 2, pick(0, GBUF_WORDS - 64),
                       pick(0, GBUF_WORDS - 64));
      v = check(c, 0);
    end while (v.malformed);
    return c;
  endfunction

  // Build a job of body commands (not counting the JOB) for a ring. The
  // commands are placed at the ring's host tail onwards but not posted.
  function automatic int make_job(int r, int body, int fence_percent, bit irq, ref cmd_t cmds[$]);
    job_t j;
    int   fence_pos;
    int   jn;
    cmd_t head;
    jn = jobs.size();
    j.ring = r;
    j.start = int'(host_tail[r]);
    j.length = body + 1;
    j.irq = irq;
    j.fence_irqs = 0;
    head = '0;
    put(head, 0, 0, 8, 8'h01);
    put(head, 0, 8, 1, irq);
    put(head, 1, 0, 16, body + 1);
    cmds.push_back(head);
    fence_pos = -1;
    for (int p = 1; p <= body; p++) begin
      cmd_t c;
      if (chance(fence_percent)) begin
        bit fi;
        fi = chance(50);
        c  = '0;
        put(c, 0, 0, 8, 8'h08);
        put(c, 0, 8, 1, fi);
        fence_pos = p;
        j.fence_irqs += fi;
      end else begin
        cmd_info_t   ci;
        int unsigned id;
        id = next_id++;
        if (chance(50)) c = build_dma(id, chance(50));
        else if (chance(75)) c = build_tmatmul(id);
        else c = build_tmu(id);
        ci.ring = r;
        ci.job = jn;
        ci.pos = p;
        ci.fence_pos = fence_pos;
        ci.index = (j.start + p) % 65536;
        ci.stale = 0;
        ci.pushed = 0;
        ci.started = 0;
        ci.completed = 0;
        info[id] = ci;
        j.ids.push_back(id);
      end
      cmds.push_back(c);
    end
    jobs.push_back(j);
    return jn;
  endfunction

  // Write commands into the ring at the host tail and optionally post them
  task automatic write_ring(int r, ref cmd_t cmds[$]);
    for (int i = 0; i < cmds.size(); i++) begin
      ring_mem[r][(host_tail[r]+i)%ring_size(r)] = cmds[i];
    end
  endtask

  task automatic set_tail(int r, int unsigned value);
    host_tail[r] = value % 65536;
    ring_cfg[r].tail <= RING_PTR_W'(value);
  endtask

  // Build, write and post a whole job
  task automatic post_job(int r, int body, int fence_percent, output int jn);
    cmd_t cmds[$];
    bit   irq;
    irq = chance(50);
    jn  = make_job(r, body, fence_percent, irq, cmds);
    write_ring(r, cmds);
    expect_jobs_done[r]++;
    expect_job_irqs += irq;
    expect_fence_irqs += jobs[jn].fence_irqs;
    set_tail(r, host_tail[r] + cmds.size());
  endtask

  // ==========================================================================
  // Fetch responder
  // ==========================================================================
  typedef struct {
    int          ring;
    int          slot;
    int          cmds;
    int unsigned moves;  // moves of the ring before the burst was taken
    time         formed;  // edge at which the request was raised
  } fetch_entry_t;

  fetch_req_t   fetch_queue[$];
  fetch_entry_t fetch_log[$];  // bursts taken since the reset, in order
  int unsigned  fetch_delivered;  // bursts of fetch_log whose last beat was sent
  int unsigned  fetch_requests;
  int unsigned  fetch_errors_sent;

  // Ring moves: pointer loads at the port and jobs dropped at issue
  int unsigned  ring_moves[NUM_RINGS];
  int unsigned  ring_drops[NUM_RINGS];
  int unsigned  moves_before[NUM_RINGS];  // ring_moves before the moves of the last edge
  time          moved_at[NUM_RINGS];  // edge of the last move
  int unsigned  req_moves;  // moves of its ring before the open request was formed
  time          req_formed;
  bit           track_moves;

  // Ring bases before their last change, kept by the fetch log below
  logic [AXI_ADDR_W-1:0] base_old  [NUM_RINGS];
  logic [AXI_ADDR_W-1:0] base_seen [NUM_RINGS];

  function automatic bit slot_at(logic [AXI_ADDR_W-1:0] addr, bit old, output int r,
                                 output int slot);
    for (int i = 0; i < NUM_RINGS; i++) begin
      longint offset;
      offset = longint'(addr) - longint'(old ? base_old[i] : ring_cfg[i].base);
      if (offset >= 0 && offset < 64 * ring_size(i)) begin
        r = i;
        slot = int'(offset / 64);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit slot_of(logic [AXI_ADDR_W-1:0] addr, output int r, output int slot);
    bit hit;
    hit = slot_at(addr, 0, r, slot);
    return hit;
  endfunction

  // A burst formed in the cycle of a base write still holds the old base
  function automatic bit slot_any(logic [AXI_ADDR_W-1:0] addr, output int r, output int slot);
    bit hit;
    hit = slot_at(addr, 0, r, slot);
    if (!hit) hit = slot_at(addr, 1, r, slot);
    return hit;
  endfunction

  logic fetch_req_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_queue.delete();
      fetch_log.delete();
      fetch_req_seen <= 1'b0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_moves[r]   = 0;
        ring_drops[r]   = 0;
        moves_before[r] = 0;
        moved_at[r]     = 0;
      end
    end else begin
      int unsigned moves_now[NUM_RINGS];

      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_cfg[r].base !== base_seen[r]) begin
          base_old[r]  = base_seen[r];
          base_seen[r] = ring_cfg[r].base;
        end
      end

      // Moves of this edge
      moves_now = ring_moves;
      for (int r = 0; r < NUM_RINGS; r++) begin
        bit drop;
        drop = dut.drop_valid && int'(dut.drop_ring) == r;
        if (track_moves) note_move(r, ptr_load_port[r], drop);
        if (ptr_load_port[r] || drop) begin
          ring_moves[r]++;
          moved_at[r] = $time;
        end
        ring_drops[r] += drop;
      end
      if (track_moves) note_in_flight();

      // A request first seen here was formed in the cycle that ended at the
      // last edge. One formed in the cycle of a move of its ring still holds
      // the address from before the move, and its burst is stale. A base
      // written with a load in the cycle after the request was formed is
      // already seen here, so the old base is allowed with that move too.
      if (fetch_req.valid && !fetch_req_seen) begin
        int r;
        int slot;
        int start_index;
        bit placed;
        fetch_requests++;
        req_moves  = 0;
        req_formed = $time - 2;
        // Calls with outputs are kept out of && and ||, whose right side the
        // simulator was seen to evaluate in any case
        placed = slot_of(fetch_req.addr, r, slot);
        if (!placed) begin
          placed = slot_at(fetch_req.addr, 1, r, slot);
          if (placed) placed = moves_now[r] != moves_before[r] || ring_moves[r] != moves_now[r];
        end
        if (!placed) begin
          fail($sformatf("fetch outside every ring %h", fetch_req.addr));
        end else begin
          req_moves = moves_before[r];
          if (fetch_req.cmds == 0 || fetch_req.cmds > 8) fail("fetch burst size");
          if (slot + fetch_req.cmds > ring_size(r)) fail("fetch crosses the ring end");
          if ((fetch_req.addr % 4096) + 64 * fetch_req.cmds > 4096) fail("fetch crosses 4 KB");
          // The pointer already moved past the burst, so it must not pass the tail
          start_index = int'(fetcher_ptr[r]) - int'(fetch_req.cmds);
          if (signed'(16'(ring_cfg[r].tail - fetcher_ptr[r])) < 0) begin
            fail($sformatf("ring %0d fetched past the tail", r));
          end
          if ((start_index % ring_size(r) + ring_size(r)) % ring_size(r) != slot &&
              moves_now[r] == moves_before[r]) begin
            fail("fetch address does not match the fetch pointer");
          end
        end
      end
      fetch_req_seen <= fetch_req.valid && !fetch_req_ready;
      if (fetch_req.valid && fetch_req_ready) begin
        fetch_entry_t fe;
        fe.ring = -1;
        fe.slot = -1;
        fe.cmds = int'(fetch_req.cmds);
        void'(slot_any(fetch_req.addr, fe.ring, fe.slot));
        fe.moves = req_moves;
        fe.formed = req_formed;
        fetch_queue.push_back(fetch_req);
        fetch_log.push_back(fe);
      end
      moves_before = moves_now;
    end
  end

  always @(posedge clk) begin
    fetch_req_ready <= chance(60);
  end

  // One beat a cycle at most, with a random delay before each burst and
  // occasional gaps between beats
  fetch_req_t  rsp_req;
  bit          rsp_active;
  int unsigned rsp_gap;
  int unsigned rsp_cmd;
  int unsigned rsp_beat;
  bit          rsp_bad;
  int unsigned err_beat;  // beat of a command that carries an injected error
  axi_resp_e   ferr_resp;  // response of an injected error
  axi_resp_e   rsp_resp;
  int unsigned rsp_err_beat;
  bit          rsp_live;  // the command of this beat reaches the fetcher

  // The last beat sent, settled at the edge that the unit takes it
  typedef struct {
    bit        valid;
    int        ring;
    int        slot;
    int        burst;
    int        cmd;
    bit        live;
    bit        done;  // last beat of its command
    bit        bad;  // its command carries an error
    axi_resp_e resp;
  } rnd_beat_t;

  rnd_beat_t   rnd_beat;
  int unsigned rnd_pushes;

  // Injected errors in the order their failing beats were sent
  typedef struct {
    int          ring;
    int          slot;
    int unsigned cycle;
  } ferr_sent_t;

  ferr_sent_t  ferr_log[$];

  // The first beat of one slot waits until a command has been offered at an
  // engine port, so that a fetch error can be placed after a job's start
  bit          hold_beat;
  int          hold_ring;
  int          hold_slot;
  int unsigned hold_id;
  int unsigned hold_limit;

  function automatic bit beat_held();
    int r;
    int slot;
    if (!hold_beat || rsp_beat != 0 || cycle >= hold_limit) return 0;
    if (!slot_any(rsp_req.addr + AXI_ADDR_W'(64 * rsp_cmd), r, slot)) return 0;
    return r == hold_ring && slot == hold_slot && !id_offered(hold_id);
  endfunction

  always @(posedge clk) begin
    fetch_rsp_t beat;
    beat = '0;
    // Pushes are numbered as in the stale reference below
    if (rnd_on && rst_n) settle_random_beat();
    if (rnd_on && rst_n && dut.push_valid) begin
      note_random_push(rnd_pushes, int'(dut.push_ring), int'(dut.push_index));
    end
    if (rst_n && dut.push_valid) rnd_pushes++;
    rnd_beat.valid = 0;
    if (!rst_n) begin
      rnd_pushes = 0;
      rsp_active = 0;
      fetch_delivered = 0;
    end else if (rsp_active) begin
      if (rsp_gap != 0 || beat_held()) begin
        if (rsp_gap != 0) rsp_gap--;
      end else begin
        int   r;
        int   slot;
        cmd_t cmd;
        void'(slot_any(rsp_req.addr + AXI_ADDR_W'(64 * rsp_cmd), r, slot));
        cmd = ring_mem[r].exists(slot) ? ring_mem[r][slot] : '0;
        // A move of the ring or a skip during a command discards all of it
        if (rnd_on) rsp_live = (rsp_beat == 0 || rsp_live) && read_live(r, slot);
        if (rsp_beat == 0) begin
          rsp_bad = 0;
          if (err_slot_count[r].exists(slot) && err_slot_count[r][slot] != 0) begin
            rsp_bad = 1;
            err_slot_count[r][slot]--;
            fetch_errors_sent++;
            rsp_resp     = err_slot_resp[r].exists(slot) ? err_slot_resp[r][slot] : ferr_resp;
            rsp_err_beat = rnd_on ? pick(0, BEATS - 1) : err_beat;
          end
        end
        if (rsp_bad && rsp_beat == rsp_err_beat) begin
          ferr_log.push_back('{ring: r, slot: slot, cycle: cycle});
        end
        rnd_beat = '{valid: rnd_on, ring: r, slot: slot, burst: int'(fetch_delivered),
                     cmd: int'(rsp_cmd), live: rsp_live, done: rsp_beat == BEATS - 1,
                     bad: rsp_bad, resp: rsp_resp};
        beat.valid = 1'b1;
        beat.data  = cmd[rsp_beat*WORD_W+:WORD_W];
        beat.resp  = (rsp_bad && rsp_beat == rsp_err_beat) ? rsp_resp : AXI_RESP_OKAY;
        beat.last  = (rsp_cmd == rsp_req.cmds - 1) && (rsp_beat == BEATS - 1);
        rsp_gap    = chance(10) ? pick(1, 3) : 0;
        if (rsp_beat == BEATS - 1) begin
          if (track_moves && engine_opcode(cmd[7:0])) begin
            note_delivery(r, cmd_id(cmd), fetch_log[fetch_delivered].moves);
          end
          rsp_beat = 0;
          rsp_cmd++;
        end else begin
          rsp_beat++;
        end
        if (beat.last) begin
          rsp_active = 0;
          fetch_delivered++;
        end
      end
    end else if (fetch_queue.size() != 0) begin
      rsp_req    = fetch_queue.pop_front();
      rsp_active = 1;
      rsp_gap    = pick(0, 12);
      rsp_cmd    = 0;
      rsp_beat   = 0;
    end
    fetch_rsp <= beat;
  end

  // ==========================================================================
  // Engine models
  // ==========================================================================
  typedef struct {
    tag_t        tag;
    int unsigned id;
    int unsigned release_at;
    int unsigned complete_at;
    bit          released;
    bit          fail;
  } work_t;

  work_t       work                                             [NUM_ENG] [$];
  int unsigned dma_err_id;  // id whose DMA reports an AXI error
  bit          dma_err_sent;
  int unsigned slow;  // extra engine delay
  int unsigned capacity                                         [NUM_ENG];
  bit          stall_engine                                     [NUM_ENG];
  bit          hold_release;  // no release until cleared, then one per engine

  function automatic int unsigned work_delay(int unsigned base);
    return base + pick(0, 6 + slow);
  endfunction

  task automatic accept(int e, tag_t tag, int unsigned id, bit store);
    work_t w;
    w.tag         = tag;
    w.id          = id;
    w.release_at  = cycle + work_delay(2);
    w.complete_at = w.release_at + (store ? pick(10, 60) : 0);
    w.released    = 0;
    w.fail        = (e == 0) && (id == dma_err_id);
    work[e].push_back(w);
    // Queued commands are removed in the first cycle of an abort
    if (abort && abort_q) fail($sformatf("command %0d started during an abort", id));
    if (!info.exists(id)) fail($sformatf("engine %0d got unknown id %0d", e, id));
    else if (info[id].completed) fail($sformatf("removed command %0d started", id));
    else info[id].started = 1;
  endtask

  // Ready, events and errors, one release and one completion per engine
  always @(posedge clk) begin
    tag_event_t rel[NUM_ENG];
    tag_event_t cpl[NUM_ENG];
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENG; e++) work[e].delete();
      dma_ready <= 1'b0;
      tmu_ready <= 1'b0;
      for (int c = 0; c < NUM_CORES; c++) core_ready[c] <= 1'b0;
      dma_release  <= '0;
      dma_complete <= '0;
      dma_err      <= '0;
      tmu_release  <= '0;
      tmu_complete <= '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        core_release[c]  <= '0;
        core_complete[c] <= '0;
      end
    end else begin
      // Take commands
      if (dma_valid && dma_ready)
        accept(0, dma_issue.tag, cmd_id(cmd_t'(dma_issue.cmd)), dma_issue.cmd.store);
      if (tmu_valid && tmu_ready) accept(1, tmu_issue.tag, cmd_id(cmd_t'(tmu_issue.cmd)), 0);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_valid[c] && core_ready[c]) begin
          if (core_issue[c].cmd[8] != 1'(c)) fail("TMATMUL sent to the wrong core");
          accept(2 + c, core_issue[c].tag, cmd_id(core_issue[c].cmd), 0);
        end
      end

      // Abort: started work stops at the next boundary
      if (abort) begin
        for (int e = 0; e < NUM_ENG; e++) begin
          for (int i = 0; i < work[e].size(); i++) begin
            if (work[e][i].release_at > cycle + 3) work[e][i].release_at = cycle + 3;
            if (work[e][i].complete_at > work[e][i].release_at + 20) begin
              work[e][i].complete_at = work[e][i].release_at + 20;
            end
          end
        end
      end

      dma_err <= '0;
      for (int e = 0; e < NUM_ENG; e++) begin
        rel[e] = '0;
        cpl[e] = '0;
        // Completion of a tag released in an earlier cycle
        for (int i = 0; i < work[e].size(); i++) begin
          if (work[e][i].released && work[e][i].complete_at <= cycle) begin
            cpl[e] = '{valid: 1'b1, tag: work[e][i].tag};
            info[work[e][i].id].completed = 1;
            work[e].delete(i);
            break;
          end
        end
        for (int i = 0; i < work[e].size(); i++) begin
          if (!work[e][i].released && work[e][i].release_at <= cycle && !hold_release) begin
            if (work[e][i].fail && !dma_err_sent) begin
              dma_err <= '{
                valid: 1'b1,
                tag: work[e][i].tag,
                id: 2'd1,
                addr: 40'h12_3456_7890,
                resp: AXI_RESP_DECERR
              };
              dma_err_sent = 1;
            end
            rel[e] = '{valid: 1'b1, tag: work[e][i].tag};
            work[e][i].released = 1;
            break;
          end
        end
      end
      dma_release  <= rel[0];
      dma_complete <= cpl[0];
      tmu_release  <= rel[1];
      tmu_complete <= cpl[1];
      for (int c = 0; c < NUM_CORES; c++) begin
        core_release[c]  <= rel[2+c];
        core_complete[c] <= cpl[2+c];
      end

      dma_ready <= chance(70) && work[0].size() < capacity[0] && !stall_engine[0];
      tmu_ready <= chance(50) && work[1].size() < capacity[1] && !stall_engine[1];
      for (int c = 0; c < NUM_CORES; c++) begin
        core_ready[c] <= chance(70) && work[2+c].size() < capacity[2+c] && !stall_engine[2+c];
      end
    end
  end

  // ==========================================================================
  // Issue monitor: order, FENCE and job serialization
  // ==========================================================================
  int unsigned last_pos[int];  // per job, position of the last command pushed
  int current_job;
  int unsigned last_index;  // ring index of the last command the issue stage took
  int unsigned host_abort_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      current_job = -1;
      abort_q <= 1'b0;
    end else begin
      bit pushed;
      pushed = dut.dma_push_valid || dut.tmu_push_valid;
      for (int c = 0; c < NUM_CORES; c++) pushed |= dut.core_push_valid[c];
      abort_q <= abort;
      // Commands still queued at the end of an abort were removed
      if (abort_done) begin
        foreach (info[k]) begin
          if (info[k].pushed && !info[k].started) info[k].completed = 1;
        end
      end
      if (host_abort && !abort) host_abort_index = (last_index + 1) % 65536;
      if (dut.dec_valid && dut.dec_ready && !abort && !issue_discard) begin
        last_index = dut.dec_index;
      end
      if (pushed) begin
        int unsigned id;
        cmd_info_t   ci;
        id = cmd_id(dut.dec_cmd);
        if (abort) fail("command pushed during an abort");
        if (!info.exists(id)) begin
          fail($sformatf("unknown command %0d issued", id));
        end else begin
          ci = info[id];
          if (ci.stale) fail($sformatf("stale command %0d from an older lap issued", id));
          if (ci.pushed) fail($sformatf("command %0d issued twice", id));
          info[id].pushed = 1;
          issued_total++;
          // In order within the job, and the job started after the previous one
          if (ci.job != current_job) begin
            foreach (info[k]) begin
              if (info[k].pushed && !info[k].completed && info[k].job != ci.job) begin
                fail(
                  $sformatf(
                  "job %0d started before command %0d of job %0d completed", ci.job, k, info[k].job
                  ));
                break;
              end
            end
            current_job = ci.job;
            job_order.push_back(ci.ring);
            job_starts.push_back(ci.job);
          end
          if (last_pos.exists(ci.job) && last_pos[ci.job] >= ci.pos) fail("out-of-order issue");
          last_pos[ci.job] = ci.pos;
          foreach (info[k]) begin
            if (info[k].job == ci.job && info[k].pos < ci.fence_pos && !info[k].completed) begin
              fail($sformatf("command %0d passed a FENCE before %0d completed", id, k));
              break;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Scoreboard reference: hazards against commands not yet released
  // ==========================================================================
  // A command must not issue while an earlier command that has not released
  // writes a region it reads or writes, or reads a region it writes. An event
  // counts from the cycle after it, and a command that reads and writes one
  // region does not wait for itself. A command with no such hazard, a free
  // tag and room in its queue must issue at once.
  typedef enum int {
    HZ_RAW = 0,
    HZ_WAR = 1,
    HZ_WAW = 2
  } hazard_e;

  localparam int unsigned NUM_CLASSES = 3;  // DMA, core, TMU

  bit          ref_busy     [NUM_TAGS];
  bit          ref_queued   [NUM_TAGS];
  bit          ref_holds    [NUM_TAGS];
  region_set_t ref_rd       [NUM_TAGS];
  region_set_t ref_wr       [NUM_TAGS];
  int          ref_class    [NUM_TAGS];
  int unsigned wait_cycles  [3][NUM_CLASSES][NUM_CLASSES];  // type, holder, waiter
  int unsigned multi_release_cycles;
  int unsigned self_rw_issued;
  int unsigned last_release_cycle;
  int unsigned last_push_cycle;
  int unsigned all_release_cycle;
  int unsigned push_cycle        [int unsigned];

  function automatic int class_of(logic [7:0] opcode);
    case (opcode)
      8'h02:   return 0;
      8'h06:   return 2;
      default: return 1;
    endcase
  endfunction

  // Hazard types of a command against one holder
  function automatic bit [2:0] hazards_with(region_set_t rd, region_set_t wr, int t);
    bit [2:0] h;
    h[HZ_RAW] = (rd & ref_wr[t]) != '0;
    h[HZ_WAR] = (wr & ref_rd[t]) != '0;
    h[HZ_WAW] = (wr & ref_wr[t]) != '0;
    return h;
  endfunction

  function automatic bit ref_hazard(region_set_t rd, region_set_t wr);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (ref_holds[t] && hazards_with(rd, wr, t) != '0) return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned total_waits(hazard_e h);
    int unsigned n;
    n = 0;
    for (int a = 0; a < int'(NUM_CLASSES); a++) begin
      for (int b = 0; b < int'(NUM_CLASSES); b++) n += wait_cycles[h][a][b];
    end
    return n;
  endfunction

  task automatic ref_counters_init();
    foreach (wait_cycles[h, a, b]) wait_cycles[h][a][b] = 0;
    multi_release_cycles = 0;
    self_rw_issued = 0;
    last_release_cycle = 0;
    last_push_cycle = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        ref_busy[t]   = 0;
        ref_queued[t] = 0;
        ref_holds[t]  = 0;
      end
    end else begin
      bit         pushed;
      bit         engine_cmd;
      bit         room;
      bit         tag_free;
      logic [7:0] opcode;
      int         cls;
      verdict_t   v;
      tag_event_t rel[NUM_ENG];
      tag_event_t cpl[NUM_ENG];
      tag_event_t st [NUM_ENG];
      int         releases;

      pushed = dut.dma_push_valid || dut.tmu_push_valid;
      for (int c = 0; c < NUM_CORES; c++) pushed |= dut.core_push_valid[c];
      opcode     = dut.dec_cmd[7:0];
      cls        = class_of(opcode);
      engine_cmd = opcode == 8'h02 || opcode == 8'h03 || opcode == 8'h06;
      v          = check(dut.dec_cmd, 0);

      // Issue in this cycle
      if (pushed) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (ref_holds[t] && hazards_with(v.rd, v.wr, t) != '0) begin
            fail($sformatf("command %0d issued with hazards %b against tag %0d",
                           cmd_id(dut.dec_cmd), hazards_with(v.rd, v.wr, t), t));
          end
        end
        if (ref_busy[dut.push_tag]) fail($sformatf("tag %0d allocated while in use", dut.push_tag));
        if ((v.rd & v.wr) != '0) self_rw_issued++;
        last_push_cycle = cycle;
        push_cycle[cmd_id(dut.dec_cmd)] = cycle;
      end else if (dut.dec_valid && !dut.dec_first && !issue_discard && !abort &&
                   engine_cmd && !v.malformed && !issue_malformed &&
                   !issue_unsupported && !host_abort && !dma_err.valid &&
                   !dut.ferr_valid) begin
        room = 1'b0;
        case (cls)
          0: room = dut.dma_push_ready;
          2: room = dut.tmu_push_ready;
          default: begin
            for (int c = 0; c < NUM_CORES; c++) begin
              if (dut.dec_cmd[8] == 1'(c)) room = dut.core_push_ready[c];
            end
          end
        endcase
        tag_free = 1'b0;
        for (int t = 0; t < NUM_TAGS; t++) tag_free |= !ref_busy[t];
        if (!ref_hazard(v.rd, v.wr)) begin
          if (room && tag_free) begin
            fail($sformatf("command %0d held at issue with no hazard", cmd_id(dut.dec_cmd)));
          end
        end else begin
          for (int t = 0; t < NUM_TAGS; t++) begin
            if (ref_holds[t]) begin
              bit [2:0] h;
              h = hazards_with(v.rd, v.wr, t);
              for (int k = 0; k < 3; k++) if (h[k]) wait_cycles[k][ref_class[t]][cls]++;
            end
          end
        end
      end

      // Engine events of this cycle
      rel[0] = dma_release;
      cpl[0] = dma_complete;
      st[0]  = '{valid: dma_valid && dma_ready, tag: dma_issue.tag};
      rel[1] = tmu_release;
      cpl[1] = tmu_complete;
      st[1]  = '{valid: tmu_valid && tmu_ready, tag: tmu_issue.tag};
      for (int c = 0; c < NUM_CORES; c++) begin
        rel[2+c] = core_release[c];
        cpl[2+c] = core_complete[c];
        st[2+c]  = '{valid: core_valid[c] && core_ready[c], tag: core_issue[c].tag};
      end
      releases = 0;
      for (int e = 0; e < NUM_ENG; e++) begin
        if (st[e].valid) ref_queued[st[e].tag] = 0;
        if (rel[e].valid) begin
          if (!ref_holds[rel[e].tag]) fail($sformatf("release of tag %0d not held", rel[e].tag));
          ref_holds[rel[e].tag] = 0;
          releases++;
        end
        if (cpl[e].valid) begin
          ref_busy[cpl[e].tag]  = 0;
          ref_holds[cpl[e].tag] = 0;
        end
      end
      if (releases >= 2) multi_release_cycles++;
      if (releases == NUM_ENG) all_release_cycle = cycle;
      if (releases != 0) last_release_cycle = cycle;

      // Abort: commands not started leave with their regions
      if (abort) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (ref_queued[t]) begin
            ref_busy[t]   = 0;
            ref_queued[t] = 0;
            ref_holds[t]  = 0;
          end
        end
      end

      if (pushed) begin
        ref_busy[dut.push_tag]   = 1;
        ref_queued[dut.push_tag] = 1;
        ref_holds[dut.push_tag]  = 1;
        ref_rd[dut.push_tag]     = v.rd;
        ref_wr[dut.push_tag]     = v.wr;
        ref_class[dut.push_tag]  = cls;
      end

      // With no tag in use, nothing holds a region
      if (abort_done || (!busy && !abort)) begin
        if (!issue_sb_empty) fail("scoreboard not empty with no tag in use");
      end
    end
  end

  // Interrupts and error log
  always @(posedge clk) begin
    if (rst_n) begin
      seen_job_irqs += $countones(job_done);
      seen_fence_irqs += fence_irq;
      if (err_valid) seen_errs.push_back(err_entry);
    end
  end

  // ==========================================================================
  // Fetch pointer monitor
  // ==========================================================================
  // The issue of a JOB is not visible at the ports, so a job counts as started
  // once a command of it is offered at an engine port, once jobs_done counts
  // it, or once an abort logs one of its commands. While no started job runs,
  // the next job of each ring may have started unseen, and the bound reaches
  // to its end. Evidence may come up to PTR_SLACK cycles after the pointer.
  localparam int unsigned PTR_SLACK = 8;

  bit          job_started   [int];
  bit          job_ended     [int];
  int unsigned port_seen     [int unsigned];  // first cycle at an engine port
  int          ptr_bound     [NUM_RINGS];
  int unsigned ptr_prev      [NUM_RINGS];
  bit          ptr_load_q    [NUM_RINGS];
  int unsigned done_prev     [NUM_RINGS];
  int unsigned ptr_hist      [NUM_RINGS][$];
  int unsigned limit_hist    [NUM_RINGS][$];
  time         time_hist     [NUM_RINGS][$];
  bit          ptr_back_seen [NUM_RINGS];
  bit          ptr_over_seen [NUM_RINGS];
  bit          ptr_live;
  bit          abort_open;
  bit          abort_prev;

  function automatic bit ahead(int a, int b);
    return signed'(16'(a - b)) > 0;
  endfunction

  function automatic int job_end(int jn);
    return (jobs[jn].start + jobs[jn].length) % 65536;
  endfunction

  // Latest job of a ring that starts at a pointer value
  function automatic int job_at(int r, int pos);
    for (int j = jobs.size() - 1; j >= 0; j--) begin
      if (jobs[j].ring == r && 16'(jobs[j].start) == 16'(pos)) return j;
    end
    return -1;
  endfunction

  // Latest job of a ring that holds a command index
  function automatic int job_holding(int r, int index);
    for (int j = jobs.size() - 1; j >= 0; j--) begin
      int offset;
      offset = signed'(16'(index - jobs[j].start));
      if (jobs[j].ring == r && offset >= 0 && offset < jobs[j].length) return j;
    end
    return -1;
  endfunction

  function automatic void mark_started(int jn);
    if (jn < 0 || jn >= jobs.size()) return;
    job_started[jn] = 1;
    if (ahead(job_end(jn), ptr_bound[jobs[jn].ring])) ptr_bound[jobs[jn].ring] = job_end(jn);
  endfunction

  // Oldest started job of a ring that has not ended, or -1
  function automatic int running_of(int r);
    foreach (job_started[j]) begin
      if (j < jobs.size() && jobs[j].ring == r && !job_ended.exists(j)) return j;
    end
    return -1;
  endfunction

  function automatic bit job_running();
    for (int r = 0; r < NUM_RINGS; r++) if (running_of(r) >= 0) return 1;
    return 0;
  endfunction

  function automatic bit id_offered(int unsigned id);
    return port_seen.exists(id);
  endfunction

  function automatic void note_offer(int unsigned id);
    if (!port_seen.exists(id)) port_seen[id] = cycle;
    if (info.exists(id) && info[id].job >= 0) mark_started(info[id].job);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job_started.delete();
      job_ended.delete();
      port_seen.delete();
      for (int r = 0; r < NUM_RINGS; r++) begin
        ptr_bound[r]     = 0;
        ptr_prev[r]      = ring_status[r].fetch_ptr;
        ptr_load_q[r]    = 0;
        done_prev[r]     = ring_status[r].jobs_done;
        ptr_back_seen[r] = 0;
        ptr_over_seen[r] = 0;
        ptr_hist[r].delete();
        limit_hist[r].delete();
        time_hist[r].delete();
      end
      ptr_live   = 0;
      abort_open = 0;
      abort_prev = 0;
    end else begin
      bit running;

      // Jobs counted as done
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int unsigned k = done_prev[r]; k != ring_status[r].jobs_done; k++) begin
          int jn;
          jn = running_of(r);
          if (jn < 0) begin
            jn = job_at(r, ptr_bound[r]);
            mark_started(jn);
          end
          if (jn >= 0) job_ended[jn] = 1;
        end
        done_prev[r] = ring_status[r].jobs_done;
      end

      // Commands offered at the engine ports
      if (dma_valid) note_offer(cmd_id(cmd_t'(dma_issue.cmd)));
      if (tmu_valid) note_offer(cmd_id(cmd_t'(tmu_issue.cmd)));
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_valid[c]) note_offer(cmd_id(core_issue[c].cmd));
      end

      // Aborted jobs had started. A fetch error logged without an abort
      // belongs to a job that was dropped before it started.
      if (abort && !abort_prev) abort_open = 1;
      abort_prev = abort;
      if (err_valid && err_entry.cause != ERR_FRAMING && err_entry.cause != ERR_SYNC_OVF) begin
        if (err_entry.cause != ERR_AXI_FETCH || abort_open) begin
          int r;
          int jn;
          r = int'(err_entry.ring);
          mark_started(job_holding(r, int'(err_entry.cmd_index)));
          for (jn = running_of(r); jn >= 0; jn = running_of(r)) job_ended[jn] = 1;
        end
        abort_open = 0;
      end

      running = job_running();
      for (int r = 0; r < NUM_RINGS; r++) begin
        int unsigned now;
        int          limit;
        int          next;
        now = ring_status[r].fetch_ptr;

        // Back only after a host load
        if (ptr_live && signed'(16'(now - ptr_prev[r])) < 0 && !ptr_load_q[r] &&
            !ptr_back_seen[r]) begin
          ptr_back_seen[r] = 1;
          fail($sformatf("ring %0d fetch pointer moved back from %0d to %0d without a host load",
                         r, ptr_prev[r], now));
        end
        ptr_prev[r]   = now;
        ptr_load_q[r] = ptr_load_port[r];
        if (ptr_load_port[r]) ptr_bound[r] = int'(ptr_value);

        // Not past the last started job
        limit = ptr_bound[r];
        if (!running) begin
          next = job_at(r, limit);
          if (next >= 0) limit = job_end(next);
        end
        ptr_hist[r].push_back(now);
        limit_hist[r].push_back(limit);
        time_hist[r].push_back($time);
        if (ptr_hist[r].size() > PTR_SLACK) begin
          int unsigned old;
          int          furthest;
          time         seen;
          old      = ptr_hist[r].pop_front();
          furthest = limit_hist[r].pop_front();
          seen     = time_hist[r].pop_front();
          foreach (limit_hist[r][i]) begin
            if (ahead(limit_hist[r][i], furthest)) furthest = limit_hist[r][i];
          end
          if (ahead(old, furthest) && !ptr_over_seen[r]) begin
            ptr_over_seen[r] = 1;
            fail($sformatf("ring %0d fetch pointer %0d at %0t passed %0d, %s", r, old, seen,
                           furthest, "the end of its last started job"));
          end
        end
      end
      ptr_live = 1;
    end
  end

  // ==========================================================================
  // Stale reference
  // ==========================================================================
  // Every command pushed by the fetcher is numbered, and a move of a ring
  // records the number of the next push. A command is stale for a ring while
  // its number is below that record. The oldest command in flight is the
  // one at the decoder output, so each ring's flag must be set exactly when
  // that command is stale for it. A push in the cycle of a move counts after
  // the move.
  typedef struct {
    int unsigned seq;
    int          ring;
    int          index;
  } flight_t;

  flight_t     flight[$];
  int unsigned push_seq;
  int unsigned moved_before[NUM_RINGS];
  int unsigned pushes_total;
  int unsigned in_flight_max;
  int unsigned stale_job_pops;
  int unsigned stale_error_logs;
  int unsigned both_moves;  // cycles in which every ring moved

  // Pushes and JOBs leaving issue since the reset, and for each entry of
  // seen_errs the place in job_pops of the last JOB to leave issue up to
  // LOG_SLACK cycles before the entry, or -1
  localparam int unsigned LOG_SLACK = 4;

  typedef struct {
    int unsigned seq;
    int          ring;
    int          index;
    int unsigned cycle;
    bit          stale;
  } stream_event_t;

  stream_event_t push_log    [$];
  stream_event_t job_pops    [$];
  bit            pop_started [$];
  int            err_jobs    [$];

  function automatic bit ref_stale(int r);
    return flight.size() != 0 && flight[0].seq < moved_before[r];
  endfunction

  function automatic int flight_count(int r);
    int count;
    count = 0;
    foreach (flight[i]) count += (flight[i].ring == r);
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      flight.delete();
      push_seq = 0;
      for (int r = 0; r < NUM_RINGS; r++) moved_before[r] = 0;
    end else begin
      int unsigned held;
      int unsigned moves;
      bit          pop;
      bit          oldest_stale;

      // Count, order and flags
      held = int'(dut.u_buf.count_r) + int'(dut.u_decode.a_valid_r) +
             int'(dut.u_decode.p_valid_r) + int'(dut.u_decode.b_valid_r) +
             int'(dut.u_decode.c_valid_r);
      if (held > in_flight_max) in_flight_max = held;
      if (int'(dut.u_stale.in_flight_r) != flight.size() || held != flight.size()) begin
        fail($sformatf("in flight: count %0d, buffer and decoder %0d, reference %0d",
                       dut.u_stale.in_flight_r, held, flight.size()));
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (dut.ring_stale[r] !== ref_stale(r)) begin
          fail($sformatf("ring %0d stale flag %0d, reference %0d", r, dut.ring_stale[r],
                         ref_stale(r)));
        end
      end
      if (dut.dec_valid && flight.size() == 0) fail("decoder output with nothing in flight");
      if (dut.dec_valid && flight.size() != 0 &&
          (flight[0].ring != int'(dut.dec_ring) || flight[0].index != int'(dut.dec_index))) begin
        fail($sformatf("decoder output ring %0d index %0d, oldest pushed ring %0d index %0d",
                       dut.dec_ring, dut.dec_index, flight[0].ring, flight[0].index));
      end

      // Decisions at issue
      pop = dut.dec_valid && dut.dec_ready && flight.size() != 0;
      oldest_stale = flight.size() != 0 && flight[0].seq < moved_before[flight[0].ring];
      if (pop && dut.dec_first) begin
        job_pops.push_back('{seq: flight[0].seq, ring: flight[0].ring, index: flight[0].index,
                             cycle: cycle, stale: oldest_stale});
        pop_started.push_back(issue_start_job);
        if (rnd_on) note_random_pop(flight[0].seq, flight[0].ring, flight[0].index);
        if (oldest_stale) stale_job_pops++;
        if (oldest_stale && issue_held_log) stale_error_logs++;
        if (oldest_stale && issue_start_job) begin
          fail($sformatf("JOB of ring %0d index %0d fetched before a move of its ring started",
                         flight[0].ring, flight[0].index));
        end
        // The JOB that logs its own held fetch error is dropped whatever the
        // enable, and a ring stopped by an error drops until the host sees it
        if (!oldest_stale && issue_drop_job && ring_cfg[flight[0].ring].enable &&
            !issue_held_log && !ring_status[flight[0].ring].stopped) begin
          fail($sformatf("current JOB of enabled ring %0d index %0d dropped", flight[0].ring,
                         flight[0].index));
        end
      end

      // A body command fetched before a move of its ring leaves only with a
      // job that was dropped or aborted
      if (pop && !dut.dec_first && oldest_stale && !issue_discard &&
          !issue_aborting) begin
        fail($sformatf("body command ring %0d index %0d fetched before a move issued",
                       flight[0].ring, flight[0].index));
      end

      if (err_valid) begin
        int place;
        place = job_pops.size() - 1;
        if (place >= 0 && cycle - job_pops[place].cycle > LOG_SLACK) place = -1;
        err_jobs.push_back(place);
      end
      if (rnd_on) note_random_cycle();

      // Moves from the load port and the drop output
      if (pop) void'(flight.pop_front());
      moves = 0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ptr_load_port[r] || (dut.drop_valid && int'(dut.drop_ring) == r)) begin
          moved_before[r] = push_seq;
          moves++;
        end
      end
      if (moves == NUM_RINGS) both_moves++;
      if (dut.push_valid) begin
        flight.push_back('{seq: push_seq, ring: int'(dut.push_ring), index: int'(dut.push_index)});
        push_log.push_back('{seq: push_seq, ring: int'(dut.push_ring),
                             index: int'(dut.push_index), cycle: cycle, stale: 0});
        push_seq++;
        pushes_total++;
      end
    end
  end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================
  task automatic reset_all(int log2_0, int log2_1);
    rst_n <= 1'b0;
    host_abort <= 1'b0;
    ptr_load <= '0;
    echo_drop = 0;
    ptr_value <= '0;
    sync_wr_valid <= 1'b0;
    sync_wr_id <= '0;
    sync_wr_data <= '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_cfg[r].enable <= 1'b0;
      // The base sits just below a 4 KB boundary so that bursts must split
      ring_cfg[r].base <= AXI_ADDR_W'(40'h10_0000_0000 + r * 40'h100_0000 + 40'hFC0);
      ring_cfg[r].size_log2 <= 5'((r == 0) ? log2_0 : log2_1);
      ring_cfg[r].tail <= '0;
      host_tail[r] = 0;
      ring_mem[r].delete();
      err_slot_count[r].delete();
      err_slot_resp[r].delete();
      expect_jobs_done[r] = 0;
    end
    info.delete();
    jobs.delete();
    last_pos.delete();
    job_order.delete();
    job_starts.delete();
    expect_errs.delete();
    seen_errs.delete();
    err_jobs.delete();
    job_pops.delete();
    pop_started.delete();
    push_log.delete();
    ferr_log.delete();
    ferr_resp = AXI_RESP_SLVERR;
    hold_beat = 0;
    expect_job_irqs = 0;
    seen_job_irqs = 0;
    expect_fence_irqs = 0;
    seen_fence_irqs = 0;
    dma_err_id = '1;
    dma_err_sent = 0;
    err_beat = BEATS - 1;
    slow = 0;
    capacity[0] = 6;
    capacity[1] = 1;
    for (int c = 0; c < NUM_CORES; c++) capacity[2+c] = 1;
    for (int e = 0; e < NUM_ENG; e++) stall_engine[e] = 0;
    hold_release = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int r = 0; r < NUM_RINGS; r++) ring_cfg[r].enable <= 1'b1;
  endtask

  task automatic wait_jobs(int unsigned limit);
    int unsigned start;
    bit          done;
    start = cycle;
    do begin
      @(posedge clk);
      done = !busy && !dut.fetch_busy;
      for (int r = 0; r < NUM_RINGS; r++) begin
        done &= ring_status[r].jobs_done == expect_jobs_done[r];
      end
    end while (!done && cycle - start < limit);
    if (!done) begin
      fail($sformatf(
           "jobs did not finish: done %0d/%0d %0d/%0d",
           ring_status[0].jobs_done,
           expect_jobs_done[0],
           ring_status[1].jobs_done,
           expect_jobs_done[1]
           ));
    end
    repeat (30) @(posedge clk);
  endtask

  task automatic check_counts(string name);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_status[r].jobs_done != expect_jobs_done[r]) begin
        fail($sformatf(
             "%s: ring %0d jobs_done %0d expected %0d",
             name,
             r,
             ring_status[r].jobs_done,
             expect_jobs_done[r]
             ));
      end
    end
    if (seen_job_irqs != expect_job_irqs) begin
      fail($sformatf("%s: job interrupts %0d expected %0d", name, seen_job_irqs, expect_job_irqs));
    end
    if (seen_fence_irqs != expect_fence_irqs) begin
      fail($sformatf(
           "%s: fence interrupts %0d expected %0d", name, seen_fence_irqs, expect_fence_irqs));
    end
    if (seen_errs.size() != expect_errs.size()) begin
      fail($sformatf(
           "%s: %0d error entries, expected %0d", name, seen_errs.size(), expect_errs.size()));
    end else begin
      foreach (seen_errs[i]) begin
        if (seen_errs[i] !== expect_errs[i]) begin
          fail($sformatf("%s: error entry %p expected %p", name, seen_errs[i], expect_errs[i]));
        end
      end
    end
  endtask

  // Every command of the listed jobs must have been issued
  task automatic check_all_issued(int jn);
    foreach (jobs[jn].ids[i]) begin
      if (!info[jobs[jn].ids[i]].pushed) fail($sformatf("job %0d command never issued", jn));
    end
  endtask

  function automatic err_entry_t entry(err_cause_e cause, int r, int index,
                                       logic [AXI_ADDR_W-1:0] addr, axi_resp_e resp, int id = 0);
    err_entry_t e;
    e.cause     = cause;
    e.ring      = RING_W'(r);
    e.cmd_index = RING_PTR_W'(index);
    e.id        = AXI_ID_W'(id);
    e.addr      = addr;
    e.resp      = resp;
    return e;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] slot_addr(int r, int index);
    return ring_cfg[r].base + AXI_ADDR_W'(64 * (index % ring_size(r)));
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // Random jobs on both rings, some posted in pieces
  task automatic test_random(int unsigned jobs_per_ring);
    int jn;
    reset_all(6, 5);
    for (int n = 0; n < int'(jobs_per_ring); n++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (chance(30)) begin
          // Partly posted: the tail stops inside the job for a while
          cmd_t cmds[$];
          bit irq;
          int cut;
          int unsigned start;
          irq = chance(50);
          start = host_tail[r];
          jn = make_job(r, pick(2, 14), 15, irq, cmds);
          write_ring(r, cmds);
          expect_jobs_done[r]++;
          expect_job_irqs += irq;
          expect_fence_irqs += jobs[jn].fence_irqs;
          cut = pick(1, cmds.size() - 1);
          set_tail(r, start + cut);
          repeat (pick(20, 120)) @(posedge clk);
          set_tail(r, start + cmds.size());
        end else begin
          post_job(r, pick(0, 14), 15, jn);
        end
        // The host keeps the ring from overflowing
        while (16'(host_tail[r] - ring_status[r].fetch_ptr) > 16'(ring_size(
          r
        ) - 16)) begin
          @(posedge clk);
        end
      end
      repeat (pick(0, 40)) @(posedge clk);
    end
    wait_jobs(60000);
    for (int j = 0; j < jobs.size(); j++) check_all_issued(j);
    check_counts("random");
  endtask

  // Both rings full of short jobs: starts must alternate
  task automatic test_round_robin();
    int jn;
    reset_all(6, 6);
    for (int r = 0; r < NUM_RINGS; r++) ring_cfg[r].enable <= 1'b0;
    for (int n = 0; n < 6; n++) begin
      for (int r = 0; r < NUM_RINGS; r++) post_job(r, pick(1, 4), 0, jn);
    end
    @(posedge clk);
    for (int r = 0; r < NUM_RINGS; r++) ring_cfg[r].enable <= 1'b1;
    wait_jobs(20000);
    for (int i = 1; i < job_order.size(); i++) begin
      if (job_order[i] == job_order[i-1]) fail("round robin did not alternate rings");
    end
    if (job_order.size() != 12) fail($sformatf("%0d job starts seen", job_order.size()));
    check_counts("round robin");
  endtask

  // AXI error on a DMA command in the middle of a job
  task automatic test_dma_error();
    cmd_t cmds[$];
    int jn;
    int victim;
    int next_jn;
    reset_all(6, 6);
    slow = 30;
    jn = make_job(0, 12, 0, 0, cmds);
    // Make command 3 a DMA load and the victim
    victim = 3;
    begin
      int unsigned id;
      id = jobs[jn].ids[victim-1];
      cmds[victim] = build_dma(id, 0);
      dma_err_id = id;
    end
    write_ring(0, cmds);
    set_tail(0, host_tail[0] + cmds.size());
    expect_errs.push_back(
      entry(ERR_AXI_DATA, 0, jobs[jn].start + victim, 40'h12_3456_7890, AXI_RESP_DECERR, 1));
    post_job(0, 3, 0, next_jn);
    wait_jobs(20000);
    // Queued commands of the aborted job never start after the abort
    if (!dma_err_sent) fail("DMA error was not injected");
    if (ring_status[0].fetch_ptr != 16'(jobs[next_jn].start + jobs[next_jn].length)) begin
      fail("fetch pointer not past the next job");
    end
    check_all_issued(next_jn);
    check_counts("dma error");
  endtask

  // Ring of 64, JOB of 20 posted up to 8, error on command 3
  task automatic test_partial_abort();
    cmd_t cmds [$];
    cmd_t stale[$];
    int   jn;
    int   jn2;
    reset_all(6, 6);
    // Stale commands of an older lap in slots 20 to 63
    for (int s = 20; s < 64; s++) begin
      cmd_info_t   ci;
      int unsigned id;
      id = next_id++;
      ci.ring = 0;
      ci.job = -2;
      ci.pos = 1;
      ci.fence_pos = -1;
      ci.index = s;
      ci.stale = 1;
      ci.pushed = 0;
      ci.started = 0;
      ci.completed = 0;
      info[id] = ci;
      ring_mem[0][s] = build_dma(id, 0);
    end
    jn = make_job(0, 19, 0, 0, cmds);
    begin
      int unsigned id;
      id = jobs[jn].ids[2];
      cmds[3] = build_dma(id, 1);
      dma_err_id = id;
    end
    write_ring(0, cmds);
    host_tail[0] = 0;
    set_tail(0, 8);
    expect_errs.push_back(entry(ERR_AXI_DATA, 0, 3, 40'h12_3456_7890, AXI_RESP_DECERR, 1));
    wait (abort_done);
    repeat (50) @(posedge clk);
    if (ring_status[0].fetch_ptr != 16'd20) begin
      fail($sformatf("fetch pointer %0d after the abort, expected 20", ring_status[0].fetch_ptr));
    end
    // The rest of the aborted job is posted: the ring stays empty
    begin
      int unsigned requests_before;
      requests_before = fetch_requests;
      set_tail(0, 12);
      repeat (200) @(posedge clk);
      set_tail(0, 20);
      repeat (200) @(posedge clk);
      if (fetch_requests != requests_before) fail("ring fetched while it should look empty");
    end
    // A new job at 20; slots past it still hold stale commands
    host_tail[0] = 20;
    post_job(0, 5, 0, jn2);
    wait_jobs(20000);
    check_all_issued(jn2);
    if (ring_status[0].fetch_ptr != 16'(26)) fail("fetch pointer after the new job");
    check_counts("partial abort");
  endtask

  // Fetch errors: inside a running job, and on the JOB of a job not started
  task automatic test_fetch_error();
    cmd_t cmds[$];
    int   jn;
    reset_all(6, 6);
    // Error on command 10 of a running job
    jn = make_job(0, 14, 0, 0, cmds);
    write_ring(0, cmds);
    err_slot_count[0][10] = 1;
    set_tail(0, cmds.size());
    expect_errs.push_back(entry(ERR_AXI_FETCH, 0, 10, slot_addr(0, 10), AXI_RESP_SLVERR));
    wait (ring_status[0].stopped);
    ring_cfg[0].enable <= 1'b0;
    wait (abort_done);
    repeat (50) @(posedge clk);
    if (ring_status[0].fetch_ptr != 16'd15) fail("fetch pointer after a fetch error abort");
    if (ring_status[0].jobs_done != 0) fail("aborted job counted as done");

    // Error on the JOB of the next job: nothing starts, the ring stops at it
    cmds.delete();
    host_tail[0] = 15;
    jn = make_job(0, 4, 0, 0, cmds);
    write_ring(0, cmds);
    err_slot_count[0][15] = 1;
    set_tail(0, 15 + cmds.size());
    expect_errs.push_back(entry(ERR_AXI_FETCH, 0, 15, slot_addr(0, 15), AXI_RESP_SLVERR));
    ring_cfg[0].enable <= 1'b1;
    wait (ring_status[0].stopped);
    ring_cfg[0].enable <= 1'b0;
    repeat (100) @(posedge clk);
    if (ring_status[0].fetch_ptr != 16'd15) fail("fetch pointer not at the failed JOB");
    foreach (jobs[jn].ids[i]) if (info[jobs[jn].ids[i]].pushed) fail("discarded job ran");

    // Enabled again, the job runs from its start
    expect_jobs_done[0] = 1;
    expect_job_irqs += jobs[jn].irq;
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(20000);
    check_all_issued(jn);
    check_counts("fetch error");
  endtask

  // First command of a job is not a JOB
  task automatic test_framing();
    cmd_t bad;
    int   jn;
    reset_all(6, 6);
    post_job(0, 3, 0, jn);
    bad = '0;
    put(bad, 0, 0, 8, 8'h08);
    ring_mem[0][host_tail[0]%64] = bad;
    expect_errs.push_back(entry(ERR_FRAMING, 0, host_tail[0], '0, AXI_RESP_OKAY));
    set_tail(0, host_tail[0] + 1);
    wait (ring_status[0].stopped);
    ring_cfg[0].enable <= 1'b0;
    wait_jobs(20000);
    if (ring_status[0].fetch_ptr != 16'(host_tail[0] - 1)) fail("fetch pointer after framing");
    check_counts("framing");
  endtask

  // Host abort while a long job waits on slow engines
  task automatic test_host_abort();
    int jn;
    int jn2;
    reset_all(7, 6);
    slow = 60;
    post_job(0, 60, 5, jn);
    expect_jobs_done[0]--;
    expect_job_irqs -= jobs[jn].irq;
    expect_fence_irqs -= jobs[jn].fence_irqs;
    post_job(0, 3, 0, jn2);
    wait (issue_next_index > 16'd10);
    @(posedge clk);
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    @(posedge clk);
    expect_errs.push_back(entry(ERR_HOST_ABORT, 0, host_abort_index, '0, AXI_RESP_OKAY));
    if (!abort) fail("host abort did not abort");
    wait_jobs(40000);
    // The index logged is the next command to issue, so none after it started
    foreach (jobs[jn].ids[i]) begin
      cmd_info_t ci;
      ci = info[jobs[jn].ids[i]];
      if (ci.started && ci.index > int'(host_abort_index)) begin
        fail("a command after the logged index started");
      end
    end
    // Fence interrupts of the aborted job depend on how far it got
    expect_fence_irqs = seen_fence_irqs;
    check_all_issued(jn2);
    check_counts("host abort");
  endtask

  // Invalid opcode in the middle of a job
  task automatic test_bad_command();
    cmd_t cmds[$];
    cmd_t c;
    int   jn;
    int   jn2;
    reset_all(6, 6);
    jn = make_job(1, 6, 0, 0, cmds);
    c = cmds[4];
    put(c, 0, 0, 8, 8'h00);
    cmds[4] = c;
    write_ring(1, cmds);
    set_tail(1, cmds.size());
    expect_errs.push_back(entry(ERR_MALFORMED, 1, 4, '0, AXI_RESP_OKAY));
    post_job(1, 4, 0, jn2);
    wait_jobs(20000);
    check_all_issued(jn2);
    check_counts("malformed");
  endtask

  // ==========================================================================
  // Scoreboard scenarios
  // ==========================================================================
  function automatic int unsigned raddr(int region, int offset = 0);
    return region * REGION_WORDS + offset;
  endfunction

  // Post a job of the given commands on a ring, with the job interrupt if
  // irq is set. With posted zero or more only that many of its commands are
  // posted, and the caller moves the tail over the rest.
  task automatic post_body(int r, cmd_t body[$], output int jn, input bit irq = 0,
                           input int posted = -1);
    job_t j;
    cmd_t head;
    cmd_t cmds[$];
    int   fence_pos;
    jn = jobs.size();
    j.ring = r;
    j.start = int'(host_tail[r]);
    j.length = body.size() + 1;
    j.irq = irq;
    j.fence_irqs = 0;
    head = '0;
    put(head, 0, 0, 8, 8'h01);
    put(head, 0, 8, 1, irq);
    put(head, 1, 0, 16, body.size() + 1);
    cmds.push_back(head);
    fence_pos = -1;
    foreach (body[i]) begin
      if (body[i][7:0] == 8'h08) begin
        fence_pos = i + 1;
      end else if (body[i][7:0] != 8'h07) begin
        cmd_info_t ci;
        ci.ring = r;
        ci.job = jn;
        ci.pos = i + 1;
        ci.fence_pos = fence_pos;
        ci.index = (j.start + i + 1) % 65536;
        ci.stale = 0;
        ci.pushed = 0;
        ci.started = 0;
        ci.completed = 0;
        info[cmd_id(body[i])] = ci;
        j.ids.push_back(cmd_id(body[i]));
      end
      cmds.push_back(body[i]);
    end
    jobs.push_back(j);
    write_ring(r, cmds);
    expect_jobs_done[r]++;
    expect_job_irqs += irq;
    set_tail(r, host_tail[r] + ((posted < 0) ? cmds.size() : posted));
  endtask

  // A command of one class (0 DMA, 1 core, 2 TMU) that reads region rd and
  // writes region wr. A core or TMU command given only one of them uses the
  // spare region, and a DMA command is a store if it only reads.
  function automatic cmd_t build_access(int cls, int rd, int wr, int spare);
    int unsigned id;
    id = next_id++;
    case (cls)
      0: return (wr >= 0) ? build_dma_at(id, 0, raddr(wr, 8)) : build_dma_at(id, 1, raddr(rd, 8));
      1:
      return build_mm_at(id, pick(0, NUM_CORES - 1), raddr((rd >= 0) ? rd : spare),
                         raddr((wr >= 0) ? wr : spare, 16));
      default:
      return build_tmu_at(id, 0, raddr((rd >= 0) ? rd : spare, 32),
                          raddr((wr >= 0) ? wr : spare, 40));
    endcase
  endfunction

  // Every hazard type between every pair of queues: the later command waits
  // at issue until the earlier one releases
  task automatic test_hazard_pairs();
    string names[3] = '{"RAW", "WAR", "WAW"};
    reset_all(6, 6);
    slow = 20;
    for (int h = 0; h < 3; h++) begin
      for (int a = 0; a < int'(NUM_CLASSES); a++) begin
        for (int b = 0; b < int'(NUM_CLASSES); b++) begin
          cmd_t        body[$];
          int          x;
          int          jn;
          int unsigned prior;
          x = pick(0, 15);
          case (h)
            HZ_RAW: begin
              body.push_back(build_access(a, -1, x, 20));
              body.push_back(build_access(b, x, -1, 24));
            end
            HZ_WAR: begin
              body.push_back(build_access(a, x, -1, 21));
              body.push_back(build_access(b, -1, x, 25));
            end
            default: begin
              body.push_back(build_access(a, -1, x, 22));
              body.push_back(build_access(b, -1, x, 26));
            end
          endcase
          prior = wait_cycles[h][a][b];
          // Releases are held until the later command has reached issue
          hold_release = 1;
          post_body(0, body, jn);
          do @(posedge clk);
          while (!(dut.dec_valid && cmd_id(dut.dec_cmd) == cmd_id(body[1])) && cycle < WATCHDOG);
          repeat (4) @(posedge clk);
          hold_release = 0;
          wait_jobs(5000);
          check_all_issued(jn);
          if (wait_cycles[h][a][b] == prior) begin
            fail($sformatf("no %s wait of class %0d behind class %0d", names[h], b, a));
          end
        end
      end
    end
    check_counts("hazard pairs");
  endtask

  // Writers on every engine release in one cycle, and a store that reads all
  // their regions issues in the next
  task automatic test_multi_release();
    cmd_t        body[$];
    int          jn;
    int unsigned store_id;
    int unsigned prior;
    bit          ready;
    reset_all(6, 6);
    hold_release = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    for (int c = 0; c < NUM_CORES; c++) begin
      body.push_back(build_mm_at(next_id++, c, raddr(20), raddr(2 + c)));
    end
    body.push_back(build_tmu_at(next_id++, 0, raddr(21), raddr(2 + NUM_CORES)));
    store_id = next_id++;
    body.push_back(build_dma_at(store_id, 1, raddr(1), NUM_ENG));
    prior = multi_release_cycles;
    post_body(0, body, jn);
    // Wait until every engine holds its writer and the store waits at issue
    do begin
      @(posedge clk);
      ready = dut.dec_valid && cmd_id(dut.dec_cmd) == store_id;
      for (int e = 0; e < NUM_ENG; e++) begin
        ready &= work[e].size() == 1 && work[e][0].release_at <= cycle;
      end
    end while (!ready && cycle < WATCHDOG);
    repeat (5) @(posedge clk);
    if (info[store_id].pushed) fail("store issued before its regions were released");
    hold_release = 0;
    wait_jobs(5000);
    check_all_issued(jn);
    if (multi_release_cycles == prior) fail("no cycle with several releases");
    if (push_cycle[store_id] != all_release_cycle + 1) begin
      fail($sformatf("store issued in cycle %0d, releases in cycle %0d", push_cycle[store_id],
                     all_release_cycle));
    end
    check_counts("multi release");
  endtask

  // Commands that read and write one region issue against the state before
  // their own allocation, and later commands wait for them
  task automatic test_read_write_region();
    cmd_t        body[$];
    int          jn;
    int unsigned prior_self;
    int unsigned prior_waw;
    int unsigned prior_raw;
    reset_all(6, 6);
    slow = 20;
    body.push_back(build_mm_at(next_id++, 0, raddr(6), raddr(6, 32)));
    body.push_back(build_dma_at(next_id++, 0, raddr(6, 48)));
    body.push_back(build_tmu_at(next_id++, 2, raddr(21), raddr(6, 56)));
    body.push_back(build_dma_at(next_id++, 1, raddr(6, 56)));
    body.push_back(build_tmu_at(next_id++, 2, raddr(21), raddr(6, 56)));
    prior_self = self_rw_issued;
    prior_waw  = wait_cycles[HZ_WAW][1][0];
    prior_raw  = wait_cycles[HZ_RAW][2][0];
    // Releases are held until the load, and then the store, has reached
    // issue, so that both waits happen whatever the engine delays
    hold_release = 1;
    post_body(0, body, jn);
    for (int k = 1; k <= 3; k += 2) begin
      if (k == 3) begin
        do @(posedge clk);
        while (!info[cmd_id(body[2])].pushed && cycle < WATCHDOG);
        hold_release = 1;
      end
      do @(posedge clk);
      while (!(dut.dec_valid && cmd_id(dut.dec_cmd) == cmd_id(body[k])) && cycle < WATCHDOG);
      repeat (4) @(posedge clk);
      hold_release = 0;
    end
    wait_jobs(5000);
    check_all_issued(jn);
    if (self_rw_issued != prior_self + 3) begin
      fail($sformatf("%0d read-and-write commands issued, expected 3",
                     self_rw_issued - prior_self));
    end
    if (wait_cycles[HZ_WAW][1][0] == prior_waw) fail("load did not wait for the core");
    if (wait_cycles[HZ_RAW][2][0] == prior_raw) fail("store did not wait for the TMU");
    check_counts("read and write one region");
  endtask

  // Host abort with queued commands holding regions: they leave with their
  // regions, and the next job uses the same regions at once
  task automatic test_abort_held();
    cmd_t body[$];
    int   jn;
    int   jn2;
    int   waiting_id;
    int   load_ids[$];
    reset_all(6, 6);
    slow = 40;
    stall_engine[0] = 1;
    body.push_back(build_mm_at(next_id++, 0, raddr(22), raddr(9)));
    for (int r = 5; r <= 8; r++) begin
      load_ids.push_back(next_id);
      body.push_back(build_dma_at(next_id++, 0, raddr(r)));
    end
    waiting_id = next_id;
    body.push_back(build_mm_at(next_id++, 0, raddr(5), raddr(10)));
    body.push_back(build_dma_at(next_id++, 1, raddr(10)));
    post_body(0, body, jn);
    expect_jobs_done[0]--;
    do @(posedge clk);
    while (!(dut.dec_valid && cmd_id(dut.dec_cmd) == waiting_id && info[load_ids[3]].pushed) &&
           cycle < WATCHDOG);
    repeat (5) @(posedge clk);
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    @(posedge clk);
    expect_errs.push_back(entry(ERR_HOST_ABORT, 0, host_abort_index, '0, AXI_RESP_OKAY));
    if (!abort) fail("host abort did not abort");
    wait (abort_done);
    @(posedge clk);
    stall_engine[0] = 0;
    foreach (load_ids[i]) if (info[load_ids[i]].started) fail("a queued load started");
    if (info[waiting_id].pushed) fail("the waiting TMATMUL issued before the abort");

    body.delete();
    body.push_back(build_dma_at(next_id++, 0, raddr(5)));
    body.push_back(build_dma_at(next_id++, 0, raddr(9)));
    body.push_back(build_mm_at(next_id++, 0, raddr(5), raddr(10)));
    body.push_back(build_dma_at(next_id++, 1, raddr(10)));
    post_body(0, body, jn2);
    wait_jobs(20000);
    check_all_issued(jn2);
    check_counts("abort with held regions");
  endtask

  // Sync counters are plain registers
  task automatic test_sync_counters();
    reset_all(6, 6);
    if (sync_count != '0) fail("sync counters not reset");
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      sync_wr_valid <= 1'b1;
      sync_wr_id <= SYNC_ID_W'(i);
      sync_wr_data <= SYNC_CNT_W'(i * 7 + 1);
      @(posedge clk);
    end
    sync_wr_valid <= 1'b0;
    @(posedge clk);
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      if (sync_count[i*SYNC_CNT_W+:SYNC_CNT_W] != SYNC_CNT_W'(i * 7 + 1)) fail("sync counter");
    end
    if (sync_out_req || !sync_out_empty) fail("outbound sync request without a SIGNAL");
  endtask

  // ==========================================================================
  // Sync ports and counters
  // ==========================================================================
  // The peer side: inbound signals are sent from a queue with random gaps and
  // the outbound acknowledge is random or held low. The reference counters
  // follow the transfers and WAITs seen, and the rules of the spec are checked
  // against them every cycle.
  int unsigned in_queue      [$];
  int unsigned in_rate;
  bit          ack_hold;
  int unsigned ack_rate;
  logic [7:0]  ref_count     [NUM_SYNC_IDS];
  int unsigned out_expect    [$];  // {id, peer} of every SIGNAL, in program order
  int unsigned out_pushed    [$];
  int unsigned out_seen      [$];
  int unsigned sync_out_total;
  int unsigned sync_in_total;
  int unsigned sync_wait_total;
  int unsigned signal_wait_cycles;
  int unsigned sync_collisions;
  int unsigned write_collisions;
  int unsigned wait_hold_cycles;

  function automatic cmd_t build_sync(bit wait_cmd, int id, int peer = 0);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h07);
    put(c, 0, 8, 1, wait_cmd);
    put(c, 1, 0, 4, id);
    put(c, 1, 8, 4, peer);
    if (!wait_cmd) out_expect.push_back(id * 16 + peer);
    return c;
  endfunction

  // Peer model
  always @(posedge clk) begin
    if (!rst_n) begin
      sync_in_req  <= 1'b0;
      sync_out_ack <= 1'b0;
    end else begin
      bit sent;
      sent = sync_in_req && sync_in_ack;
      if (sent) void'(in_queue.pop_front());
      if ((sync_in_req && !sent) || (in_queue.size() != 0 && chance(in_rate))) begin
        sync_in_req <= 1'b1;
        sync_in_id  <= SYNC_ID_W'(in_queue[0]);
      end else begin
        sync_in_req <= 1'b0;
        sync_in_id  <= SYNC_ID_W'(pick(0, NUM_SYNC_IDS - 1));
      end
      sync_out_ack <= !ack_hold && chance(ack_rate);
    end
  end

  // Reference counters and rule checks
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_SYNC_IDS; i++) ref_count[i] = '0;
    end else begin
      bit            inc;
      bit            dec;
      bit            wait_at_issue;
      int            in_id;
      int            wait_id;
      logic [7:0]    next;
      inc     = sync_in_req && sync_in_ack;
      in_id   = int'(sync_in_id);
      wait_at_issue = dut.dec_valid && !dut.dec_first && dut.dec_cmd[7:0] == 8'h07 &&
                      dut.dec_cmd[8] && !dut.dec_malformed && !issue_discard &&
                      !issue_aborting;
      wait_id = int'(dut.dec_cmd[35:32]);
      dec     = wait_at_issue && dut.dec_ready;

      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        if (sync_count[i*SYNC_CNT_W+:SYNC_CNT_W] !== ref_count[i]) begin
          fail($sformatf("sync counter %0d is %0d, reference %0d", i,
                         sync_count[i*SYNC_CNT_W+:SYNC_CNT_W], ref_count[i]));
        end
      end

      // WAIT passes exactly when its registered counter is non-zero, unless
      // an abort is taken or the host writes that counter in the cycle
      if (dec && ref_count[wait_id] == 0) fail($sformatf("WAIT passed on counter %0d at zero", wait_id));
      if (wait_at_issue && !dec && ref_count[wait_id] != 0 && !host_abort && !dma_err.valid &&
          !(sync_wr_valid && int'(sync_wr_id) == wait_id)) begin
        fail($sformatf("WAIT on counter %0d at %0d held", wait_id, ref_count[wait_id]));
      end
      if (wait_at_issue && !dec) wait_hold_cycles++;

      // SIGNAL enters the queue only after every earlier command completed
      if (dut.signal_valid) begin
        out_pushed.push_back(int'(dut.dec_cmd[35:32]) * 16 + int'(dut.dec_cmd[43:40]));
        foreach (info[k]) begin
          if (info[k].pushed && !info[k].completed) begin
            fail($sformatf("SIGNAL queued before command %0d completed", k));
            break;
          end
        end
      end
      if (dut.dec_valid && !dut.dec_first && dut.dec_cmd[7:0] == 8'h07 && !dut.dec_cmd[8] &&
          !dut.dec_ready && !issue_tags_idle) begin
        signal_wait_cycles++;
      end
      if (sync_out_req && sync_out_ack) begin
        out_seen.push_back(int'(sync_out_id) * 16 + int'(sync_out_peer));
        sync_out_total++;
      end
      if (sync_out_empty !== (dut.u_sync.out_count == 0)) fail("outbound empty flag");

      // Next reference value: a host write replaces the count, a full
      // counter keeps its value and reports an overflow
      for (int i = 0; i < NUM_SYNC_IDS; i++) begin
        bit i_inc;
        bit i_dec;
        i_inc = inc && in_id == i;
        i_dec = dec && wait_id == i;
        if (i_inc && i_dec) sync_collisions++;
        if (sync_wr_valid && int'(sync_wr_id) == i) begin
          if (i_inc) write_collisions++;
          next = sync_wr_data;
          if (i_inc && next == 8'hff) expect_errs.push_back(entry(ERR_SYNC_OVF, 0, 0, '0, AXI_RESP_OKAY));
          else if (i_inc) next++;
        end else begin
          next = ref_count[i];
          if (i_inc && !i_dec) begin
            if (next == 8'hff) expect_errs.push_back(entry(ERR_SYNC_OVF, 0, 0, '0, AXI_RESP_OKAY));
            else next++;
          end else if (i_dec && !i_inc) begin
            next--;
          end
        end
        ref_count[i] = next;
      end
      if (inc) sync_in_total++;
      if (dec) sync_wait_total++;
    end
  end

  task automatic sync_reset(int unsigned in_percent, int unsigned ack_percent);
    in_queue.delete();
    out_expect.delete();
    out_pushed.delete();
    out_seen.delete();
    in_rate  = in_percent;
    ack_rate = ack_percent;
    ack_hold = 0;
    reset_all(6, 6);
  endtask

  task automatic check_out_order(string name);
    if (out_pushed.size() != out_expect.size()) begin
      fail($sformatf("%s: %0d SIGNALs queued, %0d in the program", name, out_pushed.size(),
                     out_expect.size()));
    end
    if (out_seen.size() != out_expect.size()) begin
      fail($sformatf("%s: %0d signals sent, %0d in the program", name, out_seen.size(),
                     out_expect.size()));
    end else begin
      foreach (out_seen[i]) begin
        if (out_seen[i] != out_expect[i]) begin
          fail($sformatf("%s: signal %0d sent as id %0d peer %0d, program has id %0d peer %0d",
                         name, i, out_seen[i] / 16, out_seen[i] % 16, out_expect[i] / 16,
                         out_expect[i] % 16));
        end
      end
    end
  endtask

  task automatic wait_out_empty(int unsigned limit);
    int unsigned start;
    start = cycle;
    while ((!sync_out_empty || in_queue.size() != 0) && cycle - start < limit) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!sync_out_empty) fail("outbound queue did not drain");
    if (in_queue.size() != 0) fail("inbound signals not accepted");
  endtask

  function automatic int count_of(int id);
    return int'(sync_count[id*SYNC_CNT_W+:SYNC_CNT_W]);
  endfunction

  // SIGNALs behind slow stores and loads, WAITs on signals that arrive late,
  // random acknowledge
  task automatic test_sync_order();
    cmd_t        body[$];
    int          jn;
    int unsigned prior_wait;
    sync_reset(20, 40);
    slow = 30;
    prior_wait = signal_wait_cycles;
    for (int j = 0; j < 6; j++) begin
      body.delete();
      body.push_back(build_dma_at(next_id++, 0, raddr(pick(0, 15))));
      body.push_back(build_dma_at(next_id++, 1, raddr(pick(16, 31))));
      body.push_back(build_sync(0, j, j + 1));
      body.push_back(build_sync(1, 2));
      body.push_back(build_mm_at(next_id++, pick(0, NUM_CORES - 1), raddr(3), raddr(4)));
      body.push_back(build_sync(0, 15 - j, 3));
      body.push_back(build_sync(1, 2 + j % 2));
      post_body(j % 2, body, jn);
    end
    // Signals for the WAITs arrive over time: nine on counter 2, three on 3
    repeat (200) @(posedge clk);
    for (int n = 0; n < 12; n++) begin
      in_queue.push_back((n < 9) ? 2 : 3);
      repeat (pick(20, 200)) @(posedge clk);
    end
    wait_jobs(40000);
    wait_out_empty(2000);
    check_out_order("SIGNAL order");
    if (count_of(2) != 0 || count_of(3) != 0) fail("counters not back at zero");
    if (signal_wait_cycles == prior_wait) fail("no SIGNAL waited for an earlier command");
    check_counts("SIGNAL and WAIT order");
  endtask

  // A full outbound queue holds the next SIGNAL at issue
  task automatic test_sync_queue_full();
    cmd_t body[$];
    int   jn;
    int   depth;
    sync_reset(0, 50);
    ack_hold = 1;
    depth = dut.u_sync.OUT_DEPTH;
    for (int n = 0; n < depth + 2; n++) body.push_back(build_sync(0, n, 15 - n));
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(0, body, jn);
    repeat (300) @(posedge clk);
    if (out_pushed.size() != depth) fail($sformatf("%0d SIGNALs queued with the port held", out_pushed.size()));
    if (!(dut.dec_valid && dut.dec_cmd[7:0] == 8'h07 && !dut.dec_ready)) fail("SIGNAL not held at issue");
    if (info[jobs[jn].ids[0]].pushed) fail("a command passed the held SIGNAL");
    if (ring_status[0].jobs_done != 0) fail("job ended with its SIGNALs not queued");
    ack_hold = 0;
    wait_jobs(5000);
    wait_out_empty(2000);
    check_out_order("full queue");
    check_all_issued(jn);
    check_counts("full queue");
  endtask

  // Signals arriving while WAITs decrement the same counter
  task automatic test_sync_same_cycle();
    cmd_t        body[$];
    int          jn;
    int unsigned prior;
    sync_reset(100, 50);
    prior = sync_collisions;
    for (int round = 0; round < 4; round++) begin
      body.delete();
      for (int n = 0; n < 12; n++) body.push_back(build_sync(1, 6));
      post_body(0, body, jn);
      // The counter starts at one, so every WAIT can meet an arriving signal
      @(posedge clk);
      sync_wr_valid <= 1'b1;
      sync_wr_id <= SYNC_ID_W'(6);
      sync_wr_data <= 8'd1;
      @(posedge clk);
      sync_wr_valid <= 1'b0;
      // Signals arrive one to three cycles apart once the WAITs are at issue
      do @(posedge clk);
      while (!(dut.dec_valid && dut.dec_cmd[7:0] == 8'h07) && cycle < WATCHDOG);
      for (int n = 0; n < 11; n++) begin
        in_queue.push_back(6);
        repeat (pick(1, 3)) @(posedge clk);
      end
      wait_jobs(5000);
      wait_out_empty(1000);
      if (count_of(6) != 0) fail($sformatf("counter 6 at %0d after 12 WAITs on 12 signals", count_of(6)));
    end
    if (sync_collisions == prior) fail("no signal arrived in the cycle of a WAIT on its counter");
    check_counts("signal and WAIT in one cycle");
  endtask

  // Host writes to a counter in the cycles its signals arrive. The signal is
  // added to the written value, and a written 255 overflows.
  task automatic test_sync_write_signal();
    int unsigned prior;
    sync_reset(100, 50);
    prior = write_collisions;
    for (int n = 0; n < 10; n++) in_queue.push_back(5);
    do @(posedge clk);
    while (!sync_in_req && cycle < WATCHDOG);
    for (int n = 0; n < 6; n++) begin
      sync_wr_valid <= 1'b1;
      sync_wr_id <= SYNC_ID_W'(5);
      sync_wr_data <= (n == 4) ? 8'hff : 8'(n * 40 + 3);
      @(posedge clk);
    end
    sync_wr_valid <= 1'b0;
    wait_out_empty(1000);
    if (write_collisions - prior < 4) begin
      fail($sformatf("%0d host writes met a signal, at least 4 intended", write_collisions - prior));
    end
    check_counts("host write and signal in one cycle");
  endtask

  // An increment of a full counter is logged and the counter kept
  task automatic test_sync_overflow();
    sync_reset(100, 50);
    @(posedge clk);
    sync_wr_valid <= 1'b1;
    sync_wr_id <= SYNC_ID_W'(9);
    sync_wr_data <= 8'd254;
    @(posedge clk);
    sync_wr_valid <= 1'b0;
    for (int n = 0; n < 3; n++) in_queue.push_back(9);
    wait_out_empty(1000);
    if (count_of(9) != 255) fail($sformatf("full counter reads %0d", count_of(9)));
    if (expect_errs.size() != 2) fail($sformatf("%0d overflows expected by the reference, 2 sent", expect_errs.size()));
    check_counts("counter overflow");
  endtask

  // A host abort ends a job stuck in WAIT and leaves the outbound queue and
  // the counters as they are. The retried WAIT passes on a late signal.
  task automatic test_sync_abort();
    cmd_t        body[$];
    int          jn;
    int          jn2;
    logic [7:0]  held_count [NUM_SYNC_IDS];
    sync_reset(100, 50);
    ack_hold = 1;
    @(posedge clk);
    sync_wr_valid <= 1'b1;
    sync_wr_id <= SYNC_ID_W'(12);
    sync_wr_data <= 8'd3;
    @(posedge clk);
    sync_wr_valid <= 1'b0;
    body.push_back(build_sync(0, 7, 2));
    body.push_back(build_sync(0, 8, 3));
    body.push_back(build_sync(1, 1));
    body.push_back(build_dma_at(next_id++, 0, raddr(2)));
    post_body(0, body, jn);
    expect_jobs_done[0]--;
    do @(posedge clk);
    while (!(dut.dec_valid && dut.dec_cmd[7:0] == 8'h07 && dut.dec_cmd[8]) && cycle < WATCHDOG);
    repeat (100) @(posedge clk);
    if (out_pushed.size() != 2) fail("SIGNALs before the WAIT not queued");
    if (info[jobs[jn].ids[0]].pushed) fail("a command passed the WAIT at zero");
    for (int i = 0; i < NUM_SYNC_IDS; i++) held_count[i] = ref_count[i];
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    @(posedge clk);
    expect_errs.push_back(entry(ERR_HOST_ABORT, 0, host_abort_index, '0, AXI_RESP_OKAY));
    if (!abort) fail("host abort did not abort the WAIT");
    wait (abort_done);
    repeat (20) @(posedge clk);
    if (dut.u_sync.out_count != 2 || !sync_out_req || sync_out_id != SYNC_ID_W'(7)) begin
      fail("outbound queue changed by the abort");
    end
    for (int i = 0; i < NUM_SYNC_IDS; i++) begin
      if (count_of(i) != int'(held_count[i])) fail($sformatf("counter %0d changed by the abort", i));
    end

    // Retry: the WAIT holds until a late signal, then the job runs out
    body.delete();
    body.push_back(build_sync(1, 1));
    body.push_back(build_sync(0, 9, 4));
    body.push_back(build_dma_at(next_id++, 0, raddr(2)));
    post_body(0, body, jn2);
    repeat (300) @(posedge clk);
    if (ring_status[0].jobs_done != 0) fail("retried WAIT passed without a signal");
    ack_hold = 0;
    in_queue.push_back(1);
    wait_jobs(5000);
    wait_out_empty(1000);
    check_out_order("abort during WAIT");
    check_all_issued(jn2);
    if (count_of(12) != 3) fail("untouched counter changed");
    check_counts("abort during WAIT");
  endtask

  // Reset empties the outbound queue, zeroes the counters and never
  // acknowledges an inbound signal
  task automatic test_sync_reset();
    cmd_t body[$];
    int   jn;
    sync_reset(0, 0);
    ack_hold = 1;
    for (int n = 0; n < 3; n++) body.push_back(build_sync(0, n + 4, 1));
    post_body(1, body, jn);
    in_queue.push_back(5);
    in_queue.push_back(5);
    in_rate = 100;
    wait_jobs(5000);
    repeat (20) @(posedge clk);
    if (!sync_out_req || count_of(5) != 2) fail("setup for the reset test");
    rst_n <= 1'b0;
    sync_in_req <= 1'b1;
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      if (sync_in_ack) fail("inbound acknowledge in reset");
      if (sync_out_req) fail("outbound request in reset");
    end
    if (sync_count != '0) fail("counters not zero in reset");
    if (!sync_out_empty) fail("outbound queue not empty in reset");
    in_queue.delete();
    out_expect.delete();
    out_pushed.delete();
    out_seen.delete();
    reset_all(6, 6);
  endtask

  // Malformed TMATMUL in the middle of a job, after well-formed commands
  // that are still in flight. Every command of the design is built, so no
  // well-formed command is unsupported.
  task automatic test_malformed_cmd();
    cmd_t     cmds[$];
    cmd_t     c;
    verdict_t v;
    int       jn;
    int       jn2;
    int       tries;
    reset_all(6, 6);
    jn    = make_job(0, 5, 0, 0, cmds);
    tries = 0;
    do begin
      c = gen_tmatmul();
      v = check(c, 0);
      tries++;
    end while (!v.malformed && tries < 100000);
    if (!v.malformed) begin
      fail("no malformed TMATMUL found");
      return;
    end
    cmds[2] = c;
    write_ring(0, cmds);
    set_tail(0, cmds.size());
    expect_errs.push_back(entry(ERR_MALFORMED, 0, 2, '0, AXI_RESP_OKAY));
    post_job(0, 3, 0, jn2);
    wait_jobs(20000);
    foreach (jobs[jn].ids[i]) begin
      if (info[jobs[jn].ids[i]].pos > 2 && info[jobs[jn].ids[i]].pushed) begin
        fail("command after the malformed command issued");
      end
    end
    check_all_issued(jn2);
    check_counts("malformed command");
  endtask

  // Malformed JOB: the whole job is skipped by its length
  task automatic test_bad_job();
    cmd_t     cmds[$];
    cmd_t     head;
    verdict_t v;
    int       jn;
    int       jn2;
    reset_all(6, 6);
    post_job(1, 2, 0, jn);
    jn = make_job(1, 4, 0, 0, cmds);
    head = cmds[0];
    put(head, 2, 0, 32, 32'h1);
    cmds[0] = head;
    v = check(head, 1);
    if (!v.malformed) fail("bad job: JOB with a reserved field is not malformed in the model");
    write_ring(1, cmds);
    expect_errs.push_back(entry(ERR_MALFORMED, 1, jobs[jn].start, '0, AXI_RESP_OKAY));
    set_tail(1, host_tail[1] + cmds.size());
    post_job(1, 3, 0, jn2);
    wait_jobs(20000);
    foreach (jobs[jn].ids[i]) begin
      if (info[jobs[jn].ids[i]].pushed) fail("command of a malformed job issued");
    end
    if (ring_status[1].fetch_ptr != 16'(jobs[jn2].start + jobs[jn2].length)) begin
      fail("bad job: fetch pointer not past the next job");
    end
    if (ring_status[1].stopped) fail("bad job: ring stopped");
    check_all_issued(jn2);
    check_counts("bad job");
  endtask

  // Fetch error in a job queued behind a running job: logged when its JOB
  // reaches issue, and the ring stops at the JOB
  task automatic test_fetch_poison();
    cmd_t cmds[$];
    int   jn;
    int   jn2;
    reset_all(6, 6);
    slow = 60;
    post_job(0, 8, 0, jn);
    jn2 = make_job(0, 4, 0, 0, cmds);
    write_ring(0, cmds);
    err_slot_count[0][jobs[jn2].start+2] = 1;
    set_tail(0, host_tail[0] + cmds.size());
    expect_errs.push_back(entry(ERR_AXI_FETCH, 0, jobs[jn2].start + 2,
                                slot_addr(0, jobs[jn2].start + 2), AXI_RESP_SLVERR));
    wait (seen_errs.size() != 0);
    if (ring_status[0].jobs_done != 1) fail("fetch poison: error logged before the first job ended");
    if (!ring_status[0].stopped) fail("fetch poison: ring not stopped");
    ring_cfg[0].enable <= 1'b0;
    wait_jobs(20000);
    if (ring_status[0].fetch_ptr != 16'(jobs[jn2].start)) fail("fetch pointer not at the job");
    foreach (jobs[jn2].ids[i]) if (info[jobs[jn2].ids[i]].pushed) fail("poisoned job ran");
    if (fetch_errors_sent == 0) fail("fetch poison: no error injected");

    // Enabled again, the job runs from its start
    expect_jobs_done[0]++;
    expect_job_irqs += jobs[jn2].irq;
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(20000);
    check_all_issued(jn2);
    check_counts("fetch poison");
  endtask

  // Fetch error on the first beat of a command in a running job
  task automatic test_fetch_beat_error();
    cmd_t cmds[$];
    int   jn;
    reset_all(6, 6);
    err_beat = 0;
    jn = make_job(0, 14, 0, 0, cmds);
    write_ring(0, cmds);
    err_slot_count[0][6] = 1;
    set_tail(0, cmds.size());
    expect_errs.push_back(entry(ERR_AXI_FETCH, 0, 6, slot_addr(0, 6), AXI_RESP_SLVERR));
    wait (ring_status[0].stopped);
    ring_cfg[0].enable <= 1'b0;
    wait (abort_done);
    repeat (50) @(posedge clk);
    if (ring_status[0].fetch_ptr != 16'd15) fail("fetch pointer after a first-beat error abort");
    if (ring_status[0].jobs_done != 0) fail("job with a first-beat fetch error counted as done");
    foreach (jobs[jn].ids[i]) begin
      if (info[jobs[jn].ids[i]].index >= 6 && info[jobs[jn].ids[i]].pushed) begin
        fail("command at or after the failed fetch issued");
      end
    end
    check_counts("first-beat fetch error");
  endtask

  // Fetch pointer loaded while the ring is disabled
  task automatic test_ptr_load();
    int          jn;
    int unsigned requests_before;
    reset_all(6, 6);
    ring_cfg[0].enable <= 1'b0;
    // Stale commands below the loaded pointer
    for (int s = 0; s < 20; s++) begin
      cmd_info_t   ci;
      int unsigned id;
      id = next_id++;
      ci.ring = 0;
      ci.job = -2;
      ci.pos = 1;
      ci.fence_pos = -1;
      ci.index = s;
      ci.stale = 1;
      ci.pushed = 0;
      ci.started = 0;
      ci.completed = 0;
      info[id] = ci;
      ring_mem[0][s] = build_dma(id, 0);
    end
    @(posedge clk);
    ptr_value <= RING_PTR_W'(20);
    ptr_load  <= NUM_RINGS'(1);
    @(posedge clk);
    ptr_load <= '0;
    repeat (3) @(posedge clk);
    if (ring_status[0].fetch_ptr != 16'd20) begin
      fail($sformatf("fetch pointer %0d after the load, expected 20", ring_status[0].fetch_ptr));
    end
    host_tail[0] = 20;
    requests_before = fetch_requests;
    post_job(0, 5, 0, jn);
    repeat (40) @(posedge clk);
    if (fetch_requests != requests_before) fail("disabled ring fetched");
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(20000);
    check_all_issued(jn);
    if (ring_status[0].fetch_ptr != 16'd26) fail("fetch pointer after the loaded job");
    check_counts("pointer load");
  endtask

  // ==========================================================================
  // Jobs fetched ahead
  // ==========================================================================
  localparam int unsigned STEP_LIMIT = 3000;

  // Slots from start on taken by bursts that begin at start, with every beat
  // of them sent
  function automatic bit fetched(int r, int start, int count, int first = 0);
    for (int k = first; k < fetch_log.size(); k++) begin
      if (fetch_log[k].ring == r && fetch_log[k].slot == start % ring_size(r)) begin
        int reach;
        reach = start;
        for (int j = k; j < fetch_log.size() && j < int'(fetch_delivered); j++) begin
          if (fetch_log[j].ring == r && fetch_log[j].slot == reach % ring_size(r)) begin
            reach += fetch_log[j].cmds;
          end
          if (reach >= start + count) return 1;
        end
      end
    end
    return 0;
  endfunction

  task automatic wait_fetched(int r, int start, int count, string name, int from = 0);
    int unsigned first;
    first = cycle;
    while (!fetched(r, start, count, from) && cycle - first < STEP_LIMIT) @(posedge clk);
    if (!fetched(r, start, count, from)) begin
      fail($sformatf("%s: ring %0d slots %0d to %0d not fetched", name, r, start,
                     start + count - 1));
    end
  endtask

  // A command of the job offered at an engine port or put in an engine queue
  function automatic bit job_seen(int jn);
    foreach (jobs[jn].ids[i]) begin
      if (port_seen.exists(jobs[jn].ids[i]) || info[jobs[jn].ids[i]].pushed) return 1;
    end
    return 0;
  endfunction

  task automatic wait_offered(int jn, string name);
    int unsigned first;
    first = cycle;
    while (!port_seen.exists(jobs[jn].ids[0]) && cycle - first < STEP_LIMIT) @(posedge clk);
    if (!port_seen.exists(jobs[jn].ids[0])) fail($sformatf("%s: job %0d did not start", name, jn));
  endtask

  task automatic wait_done(int r, int unsigned count, string name);
    int unsigned first;
    first = cycle;
    while (ring_status[r].jobs_done != count && cycle - first < STEP_LIMIT) @(posedge clk);
    if (ring_status[r].jobs_done != count) begin
      fail($sformatf("%s: ring %0d jobs_done %0d, expected %0d", name, r,
                     ring_status[r].jobs_done, count));
    end
    repeat (200) @(posedge clk);
  endtask

  task automatic wait_stopped(int r, string name);
    int unsigned first;
    first = cycle;
    while (!ring_status[r].stopped && cycle - first < STEP_LIMIT) @(posedge clk);
    if (!ring_status[r].stopped) fail($sformatf("%s: ring %0d not stopped", name, r));
  endtask

  task automatic check_ptr(int r, int expected, string name, string when);
    if (ring_status[r].fetch_ptr != 16'(expected)) begin
      fail($sformatf("%s: ring %0d fetch pointer %0d %s, expected %0d", name, r,
                     ring_status[r].fetch_ptr, when, expected));
    end
  endtask

  // Job A holds the DMA while job B of its ring is fetched ahead. The ring is
  // disabled, so B does not start when A ends, and runs once enabled again
  // from a new read of its slots. B asks for the job interrupt, which it
  // may raise only when it runs.
  task automatic test_ahead_disable();
    string name = "ahead disable";
    cmd_t  body[$];
    int    job_a;
    int    job_b;
    int    first;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(0, body, job_a);
    wait_offered(job_a, name);
    body.delete();
    body.push_back(build_tmu_at(next_id++, 0, raddr(2), raddr(3)));
    body.push_back(build_mm_at(next_id++, 0, raddr(4), raddr(5)));
    post_body(0, body, job_b, 1);
    wait_fetched(0, jobs[job_b].start, jobs[job_b].length, name);
    repeat (20) @(posedge clk);
    check_ptr(0, job_end(job_a), name, "with job B fetched ahead");

    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    stall_engine[0] = 0;
    expect_jobs_done[0]--;
    expect_job_irqs -= jobs[job_b].irq;
    wait_done(0, 1, name);
    if (job_seen(job_b)) fail($sformatf("%s: job B started on a disabled ring", name));
    check_ptr(0, jobs[job_b].start, name, "after job A");
    check_counts(name);

    expect_jobs_done[0]++;
    expect_job_irqs += jobs[job_b].irq;
    first = fetch_log.size();
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(5000);
    check_all_issued(job_b);
    if (!fetched(0, jobs[job_b].start, jobs[job_b].length, first)) begin
      fail($sformatf("%s: job B not read again after the enable", name));
    end
    check_ptr(0, host_tail[0], name, "after job B");
    check_counts(name);
  endtask

  // A job of ring 1 runs while ring 0 is disabled with a job fetched ahead.
  // Once enabled, the jobs of ring 0 are read again and run in ring order.
  task automatic test_ahead_two_rings();
    string name = "ahead two rings";
    cmd_t  body[$];
    int    job_a;
    int    job_x;
    int    job_c;
    int    job_d;
    int    first;
    reset_all(6, 6);
    stall_engine[0] = 1;
    stall_engine[1] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(0, body, job_a);
    wait_offered(job_a, name);
    body.delete();
    body.push_back(build_tmu_at(next_id++, 0, raddr(2), raddr(3)));
    post_body(1, body, job_x);
    wait_fetched(1, jobs[job_x].start, jobs[job_x].length, name);
    body.delete();
    body.push_back(build_mm_at(next_id++, 0, raddr(4), raddr(5)));
    post_body(0, body, job_c);
    body.delete();
    body.push_back(build_dma_at(next_id++, 0, raddr(6)));
    post_body(0, body, job_d);

    // A ends, X starts and waits for the TMU, C is fetched ahead
    stall_engine[0] = 0;
    wait_offered(job_x, name);
    wait_fetched(0, jobs[job_c].start, jobs[job_c].length, name);
    repeat (20) @(posedge clk);
    check_ptr(0, jobs[job_c].start, name, "with job C fetched ahead");
    check_ptr(1, job_end(job_x), name, "with job X running");

    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    stall_engine[1] = 0;
    expect_jobs_done[0] -= 2;
    wait_done(1, 1, name);
    if (job_seen(job_c) || job_seen(job_d)) begin
      fail($sformatf("%s: a job of ring 0 started while it was disabled", name));
    end
    check_ptr(0, jobs[job_c].start, name, "after job X");
    check_ptr(1, job_end(job_x), name, "after job X");
    check_counts(name);

    expect_jobs_done[0] += 2;
    first = fetch_log.size();
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(5000);
    check_all_issued(job_c);
    check_all_issued(job_d);
    if (!fetched(0, jobs[job_c].start, jobs[job_c].length, first)) begin
      fail($sformatf("%s: job C not read again after the enable", name));
    end
    if (!fetched(0, jobs[job_d].start, jobs[job_d].length, first)) begin
      fail($sformatf("%s: job D not read again after the enable", name));
    end
    if (port_seen.exists(jobs[job_c].ids[0]) && port_seen.exists(jobs[job_d].ids[0]) &&
        port_seen[jobs[job_c].ids[0]] >= port_seen[jobs[job_d].ids[0]]) begin
      fail($sformatf("%s: job D of ring 0 started before job C", name));
    end
    check_ptr(0, host_tail[0], name, "after job D");
    check_counts(name);
  endtask

  // While the ring is disabled the host moves the fetch pointer past the job
  // fetched ahead, to a third job
  task automatic test_ahead_ptr_load();
    string name = "ahead pointer load";
    cmd_t  body[$];
    int    job_a;
    int    job_b;
    int    job_c;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(0, body, job_a);
    wait_offered(job_a, name);
    body.delete();
    body.push_back(build_tmu_at(next_id++, 0, raddr(2), raddr(3)));
    post_body(0, body, job_b);
    body.delete();
    body.push_back(build_dma_at(next_id++, 0, raddr(4)));
    post_body(0, body, job_c);
    wait_fetched(0, jobs[job_b].start, jobs[job_b].length, name);

    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    stall_engine[0] = 0;
    expect_jobs_done[0] -= 2;
    wait_done(0, 1, name);
    if (job_seen(job_b)) fail($sformatf("%s: job B started on a disabled ring", name));
    check_ptr(0, jobs[job_b].start, name, "after job A");

    ptr_value <= RING_PTR_W'(jobs[job_c].start);
    ptr_load  <= NUM_RINGS'(1);
    @(posedge clk);
    ptr_load <= '0;
    repeat (3) @(posedge clk);
    check_ptr(0, jobs[job_c].start, name, "after the load");

    expect_jobs_done[0]++;
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(5000);
    if (job_seen(job_b)) fail($sformatf("%s: job B ran after the pointer was moved past it", name));
    check_all_issued(job_c);
    check_ptr(0, host_tail[0], name, "after job C");
    check_counts(name);
  endtask

  // A command that is not a JOB follows job B, which is fetched ahead while
  // job A runs. The framing error disables the ring before B starts.
  task automatic test_ahead_framing();
    string name = "ahead framing";
    cmd_t  body[$];
    cmd_t  bad;
    int    job_a;
    int    job_b;
    int    bad_index;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(0, body, job_a);
    wait_offered(job_a, name);
    body.delete();
    body.push_back(build_tmu_at(next_id++, 0, raddr(2), raddr(3)));
    post_body(0, body, job_b);
    bad_index = host_tail[0];
    bad = '0;
    put(bad, 0, 0, 8, 8'h08);
    ring_mem[0][bad_index%ring_size(0)] = bad;
    set_tail(0, bad_index + 1);
    expect_errs.push_back(entry(ERR_FRAMING, 0, bad_index, '0, AXI_RESP_OKAY));
    expect_jobs_done[0]--;
    wait_fetched(0, jobs[job_b].start, jobs[job_b].length, name);

    // A still holds the DMA, so B cannot have started
    wait_stopped(0, name);
    if (info[jobs[job_a].ids[0]].started) begin
      fail($sformatf("%s: job A was released before the framing error", name));
    end
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    stall_engine[0] = 0;
    wait_done(0, 1, name);
    if (job_seen(job_b)) fail($sformatf("%s: job B started after the framing error", name));
    check_ptr(0, jobs[job_b].start, name, "after the framing error");
    check_counts(name);
  endtask

  // Fetch error in job B, fetched ahead while job A runs. B is dropped when
  // its JOB reaches issue and runs from its start once the ring is enabled.
  task automatic test_ahead_fetch_error();
    string       name = "ahead fetch error";
    cmd_t        body[$];
    int          job_a;
    int          job_b;
    int          bad_index;
    int unsigned errors_before;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(0, body, job_a);
    wait_offered(job_a, name);
    body.delete();
    body.push_back(build_tmu_at(next_id++, 0, raddr(2), raddr(3)));
    body.push_back(build_mm_at(next_id++, 0, raddr(4), raddr(5)));
    body.push_back(build_dma_at(next_id++, 0, raddr(6)));
    bad_index = host_tail[0] + 2;
    errors_before = fetch_errors_sent;
    err_slot_count[0][bad_index%ring_size(0)] = 1;
    post_body(0, body, job_b);
    expect_errs.push_back(entry(ERR_AXI_FETCH, 0, bad_index, slot_addr(0, bad_index),
                                AXI_RESP_SLVERR));
    expect_jobs_done[0]--;
    wait_fetched(0, jobs[job_b].start, bad_index - jobs[job_b].start + 1, name);
    repeat (50) @(posedge clk);
    if (fetch_errors_sent == errors_before) fail($sformatf("%s: no fetch error sent", name));
    check_ptr(0, job_end(job_a), name, "with the failed job fetched ahead");

    stall_engine[0] = 0;
    wait_stopped(0, name);
    ring_cfg[0].enable <= 1'b0;
    wait_done(0, 1, name);
    if (job_seen(job_b)) fail($sformatf("%s: the failed job ran", name));
    check_ptr(0, jobs[job_b].start, name, "after the fetch error");
    check_counts(name);

    expect_jobs_done[0]++;
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(5000);
    check_all_issued(job_b);
    check_ptr(0, host_tail[0], name, "after the retry");
    check_counts(name);
  endtask

  // Commands of ring r from start delivered in order
  function automatic int fetched_count(int r, int start, int limit);
    int count;
    count = limit;
    while (count > 0 && !fetched(r, start, count)) count--;
    return count;
  endfunction

  // Long job of stores from one region, so that it takes several bursts
  task automatic post_long(int r, int body_length, output int jn);
    cmd_t body[$];
    for (int n = 0; n < body_length; n++) body.push_back(build_dma_at(next_id++, 1, raddr(2, n)));
    post_body(r, body, jn);
  endtask

  // Disable ring 0 once the head and some of the body of job B have arrived,
  // and before the rest has
  task automatic disable_mid_fetch(int job_b, string name);
    int count;
    wait_fetched(0, jobs[job_b].start, 9, name);
    ring_cfg[0].enable <= 1'b0;
    @(posedge clk);
    count = fetched_count(0, jobs[job_b].start, jobs[job_b].length);
    $display("tb_cmd: %s: %0d of %0d commands of job B fetched at the disable", name, count,
             jobs[job_b].length);
    if (count >= jobs[job_b].length) fail($sformatf("%s: job B fully fetched before the disable",
                                                    name));
  endtask

  task automatic load_ptr(int r, int value);
    ptr_value <= RING_PTR_W'(value);
    ptr_load  <= NUM_RINGS'(1 << r);
    @(posedge clk);
    ptr_load <= '0;
    repeat (3) @(posedge clk);
  endtask

  // Ring 0 is disabled while job B, fetched ahead of job A, is only partly
  // fetched. A ends, and the host moves the fetch pointer past B to job C.
  task automatic test_ahead_mid_fetch();
    string name = "ahead mid-fetch";
    cmd_t  body[$];
    int    job_a;
    int    job_b;
    int    job_c;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(0, body, job_a);
    wait_offered(job_a, name);
    post_long(0, 23, job_b);
    body.delete();
    body.push_back(build_tmu_at(next_id++, 0, raddr(1), raddr(3)));
    post_body(0, body, job_c);
    disable_mid_fetch(job_b, name);

    repeat (5) @(posedge clk);
    stall_engine[0] = 0;
    expect_jobs_done[0] -= 2;
    wait_done(0, 1, name);
    check_all_issued(job_a);
    if (job_seen(job_b)) fail($sformatf("%s: job B started on a disabled ring", name));
    check_ptr(0, jobs[job_b].start, name, "after job A");

    // Any command of B that issues from here is flagged by the issue monitor
    foreach (jobs[job_b].ids[i]) info[jobs[job_b].ids[i]].stale = 1;
    load_ptr(0, jobs[job_c].start);
    check_ptr(0, jobs[job_c].start, name, "after the load");

    expect_jobs_done[0]++;
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(5000);
    if (job_seen(job_b)) fail($sformatf("%s: job B reached an engine", name));
    check_all_issued(job_c);
    check_ptr(0, host_tail[0], name, "after job C");
    check_counts(name);
  endtask

  // Job A of ring 1 holds the DMA. Ring 0 is disabled while its job B is
  // partly fetched ahead, loaded with the same fetch pointer and enabled
  // again before A ends. B runs once, from a new fetch.
  task automatic test_ahead_same_ptr();
    string name = "ahead same pointer";
    cmd_t  body[$];
    int    job_a;
    int    job_b;
    int    job_new;
    int    first;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(1, body, job_a);
    wait_offered(job_a, name);
    post_long(0, 23, job_b);
    disable_mid_fetch(job_b, name);

    repeat (5) @(posedge clk);
    check_ptr(0, jobs[job_b].start, name, "with job B fetched ahead");
    first = fetch_log.size();
    load_ptr(0, ring_status[0].fetch_ptr);
    check_ptr(0, jobs[job_b].start, name, "after the load");

    // B is written again with new commands, which must be the ones to run
    // because the copy fetched before the load is stale
    foreach (jobs[job_b].ids[i]) info[jobs[job_b].ids[i]].stale = 1;
    expect_jobs_done[0]--;
    host_tail[0] = jobs[job_b].start;
    post_long(0, 23, job_new);
    ring_cfg[0].enable <= 1'b1;
    repeat (20) @(posedge clk);
    if (job_seen(job_new)) fail($sformatf("%s: job B started while job A ran", name));

    stall_engine[0] = 0;
    wait_jobs(5000);
    check_all_issued(job_a);
    check_all_issued(job_new);
    if (job_seen(job_b)) fail($sformatf("%s: job B ran from its old fetch", name));
    if (!fetched(0, jobs[job_new].start, jobs[job_new].length, first)) begin
      fail($sformatf("%s: job B not fetched again after the load", name));
    end
    check_ptr(0, host_tail[0], name, "after job B");
    check_ptr(1, host_tail[1], name, "after job B");
    check_counts(name);
  endtask

  // ==========================================================================
  // Ring moves behind jobs fetched ahead
  // ==========================================================================
  // A DMA load and a store of one region
  function automatic void load_store(int region, ref cmd_t body[$]);
    body.delete();
    body.push_back(build_dma_at(next_id++, 0, raddr(region)));
    body.push_back(build_dma_at(next_id++, 1, raddr(region)));
  endfunction

  // First burst of the log from entry from on that begins at a ring pointer
  function automatic int burst_at(int r, int start, int from);
    for (int k = from; k < fetch_log.size(); k++) begin
      if (fetch_log[k].ring == r && fetch_log[k].slot == start % ring_size(r)) return k;
    end
    return -1;
  endfunction

  function automatic void mark_stale(int jn);
    foreach (jobs[jn].ids[i]) info[jobs[jn].ids[i]].stale = 1;
  endfunction

  // Jobs of ring r in the order their first commands issued
  function automatic void ring_starts(int r, ref int starts[$]);
    starts.delete();
    foreach (job_starts[i]) begin
      if (job_starts[i] >= 0 && jobs[job_starts[i]].ring == r) starts.push_back(job_starts[i]);
    end
  endfunction

  task automatic check_starts(int r, int expected[$], string name);
    int  starts[$];
    bit  same;
    ring_starts(r, starts);
    same = starts.size() == expected.size();
    foreach (starts[i]) if (same && starts[i] != expected[i]) same = 0;
    if (!same) begin
      fail($sformatf("%s: ring %0d started jobs %p, expected %p", name, r, starts, expected));
    end
  endtask

  // J1 of ring 1 holds the DMA while B and C of ring 0 and J2 of ring 1 are
  // fetched ahead. B reaches issue on the disabled ring and is dropped, and
  // the fetch pointer is then loaded once with the value it reads. C was
  // fetched before the drop, so only the copies fetched after the enable
  // may run.
  task automatic test_ahead_drop_load();
    string       name = "ahead drop and load";
    cmd_t        body[$];
    int          job_j1;
    int          job_j2;
    int          job_b;
    int          job_c;
    int          new_b;
    int          new_c;
    int          first;
    int          at_b;
    int          at_j2;
    int          at_c;
    int unsigned drops;
    reset_all(6, 6);
    stall_engine[0] = 1;
    stall_engine[1] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(1, body, job_j1);
    wait_offered(job_j1, name);

    // B and C on ring 0, J2 on ring 1 one cycle later
    first = fetch_log.size();
    load_store(8, body);
    post_body(0, body, job_b);
    load_store(10, body);
    post_body(0, body, job_c);
    @(posedge clk);
    body.delete();
    body.push_back(build_tmu_at(next_id++, 0, raddr(2), raddr(3)));
    post_body(1, body, job_j2);
    wait_fetched(0, jobs[job_b].start, jobs[job_b].length, name);
    wait_fetched(1, jobs[job_j2].start, jobs[job_j2].length, name);
    wait_fetched(0, jobs[job_c].start, jobs[job_c].length, name);
    at_b  = burst_at(0, jobs[job_b].start, first);
    at_j2 = burst_at(1, jobs[job_j2].start, first);
    at_c  = burst_at(0, jobs[job_c].start, first);
    if (!(at_b >= 0 && at_b < at_j2 && at_j2 < at_c)) begin
      fail($sformatf("%s: head bursts of B, J2 and C at log entries %0d, %0d, %0d", name, at_b,
                     at_j2, at_c));
    end
    if (job_seen(job_b) || job_seen(job_c)) fail($sformatf("%s: ring 0 started during J1", name));

    // J1 ends with ring 0 disabled
    drops = ring_drops[0];
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    stall_engine[0] = 0;
    wait_offered(job_j2, name);
    repeat (20) @(posedge clk);
    if (ring_drops[0] != drops + 1) begin
      fail($sformatf("%s: %0d jobs of ring 0 dropped at issue, expected B alone", name,
                     ring_drops[0] - drops));
    end
    if (ring_status[1].jobs_done != 1) fail($sformatf("%s: J1 not counted", name));
    if (ring_status[0].jobs_done != 0) fail($sformatf("%s: ring 0 counted a job", name));
    if (job_seen(job_b) || job_seen(job_c)) begin
      fail($sformatf("%s: B or C started on a disabled ring", name));
    end
    check_ptr(0, jobs[job_b].start, name, "after the drop");

    // One load of the value read, while J2 is held
    mark_stale(job_b);
    mark_stale(job_c);
    load_ptr(0, ring_status[0].fetch_ptr);
    check_ptr(0, jobs[job_b].start, name, "after the load");

    // B and C are written again under new ids, so that a copy fetched before
    // the drop can be told from one fetched after the enable
    host_tail[0] = jobs[job_b].start;
    load_store(8, body);
    post_body(0, body, new_b);
    load_store(10, body);
    post_body(0, body, new_c);
    expect_jobs_done[0] -= 2;
    ring_cfg[0].enable <= 1'b1;
    repeat (20) @(posedge clk);
    if (ring_status[1].jobs_done != 1 || !ring_status[1].running) begin
      fail($sformatf("%s: J2 not running when ring 0 was enabled", name));
    end
    stall_engine[1] = 0;
    wait_jobs(5000);

    check_all_issued(job_j2);
    check_all_issued(new_b);
    check_all_issued(new_c);
    if (job_seen(job_b)) fail($sformatf("%s: B fetched before the drop reached an engine", name));
    if (job_seen(job_c)) fail($sformatf("%s: C fetched before the drop reached an engine", name));
    check_starts(0, '{new_b, new_c}, name);
    check_starts(1, '{job_j1, job_j2}, name);
    check_ptr(0, host_tail[0], name, "after C");
    check_counts(name);
  endtask

  // J of ring 1 holds the DMA while B of ring 0 (slots 0 to 2) is fetched
  // ahead. Ring 0 is disabled, its fetch pointer loaded past B a number of
  // times and the ring enabled again, all before J ends. With keep_first the
  // first load carries the pointer read back, as a rewrite of the ring's base
  // or size reaches the unit. B asks for the job interrupt and never runs.
  task automatic test_ahead_loads(int loads, bit keep_first = 0);
    string name;
    cmd_t  body[$];
    int    job_j;
    int    job_b;
    name = $sformatf("ahead %0d loads", loads);
    if (keep_first) name = {name, ", the first unchanged"};
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(1, body, job_j);
    wait_offered(job_j, name);
    load_store(8, body);
    post_body(0, body, job_b, 1);
    wait_fetched(0, jobs[job_b].start, jobs[job_b].length, name);

    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    if (ring_status[0].running) fail($sformatf("%s: ring 0 running before the loads", name));
    check_ptr(0, jobs[job_b].start, name, "before the loads");
    mark_stale(job_b);
    expect_jobs_done[0]--;
    expect_job_irqs -= jobs[job_b].irq;
    for (int k = 0; k < loads; k++) begin
      load_ptr(0, (k == 0 && keep_first) ? int'(ring_status[0].fetch_ptr) : job_end(job_b));
    end
    check_ptr(0, job_end(job_b), name, "after the loads");

    ring_cfg[0].enable <= 1'b1;
    repeat (5) @(posedge clk);
    if (ring_status[1].jobs_done != 0 || !ring_status[1].running) begin
      fail($sformatf("%s: J not running when ring 0 was enabled", name));
    end
    stall_engine[0] = 0;
    wait_jobs(5000);
    check_all_issued(job_j);
    if (job_seen(job_b)) fail($sformatf("%s: B reached an engine", name));
    check_starts(0, '{}, name);
    check_ptr(0, job_end(job_b), name, "after J");
    check_counts(name);
  endtask

  // ==========================================================================
  // Random ring moves
  // ==========================================================================
  localparam int unsigned MOVES_SEED = 11;
  localparam int unsigned MOVES_STEPS = 90;

  int          plan         [NUM_RINGS][$];  // jobs left in the ring, in ring order
  int          skipped_jobs [$];
  int unsigned delivered    [NUM_RINGS][$];  // engine commands sent since the last move
  int unsigned stale_new    [NUM_RINGS][$];  // stale commands still to get new ids
  int          in_flight    [NUM_RINGS];  // commands between the fetcher and issue
  int unsigned loads_met    [NUM_RINGS];  // loads with commands of the ring in flight
  int unsigned drops_met    [NUM_RINGS];  // drops with later commands in flight
  bit          ring_off     [NUM_RINGS];  // disabled with no job running
  bit          hold_random;
  int unsigned hold_until   [NUM_ENG];
  int unsigned moves_total;
  int unsigned moves_loads;
  int unsigned moves_bases;
  int unsigned moves_drops;
  int unsigned moves_stale;
  int unsigned moves_multi;  // two or more loads with stale commands in flight
  int unsigned moves_drop_load;  // a drop and a load with stale commands in flight
  int unsigned moves_skipped;
  int unsigned moves_junk;

  // Engines held and released at random
  always @(posedge clk) begin
    if (hold_random) begin
      for (int e = 0; e < NUM_ENG; e++) begin
        if (cycle >= hold_until[e]) begin
          stall_engine[e] = !stall_engine[e] && chance(60);
          hold_until[e]   = cycle + (stall_engine[e] ? pick(50, 400) : pick(10, 120));
        end
      end
    end
  end

  // No job of a ring starts while the ring is disabled
  always @(posedge clk) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_off[r] && ring_status[r].running) begin
        fail($sformatf("ring moves: a job of disabled ring %0d started", r));
        ring_off[r] = 0;
      end
    end
  end

  function automatic void make_stale(int r, int unsigned id);
    if (info.exists(id) && !info[id].pushed && !info[id].stale) begin
      info[id].stale = 1;
      stale_new[r].push_back(id);
      moves_stale++;
    end
  endfunction

  // Every engine command sent before a move of its ring and not issued by
  // then is stale. A command of a burst taken before the last move is stale
  // when it arrives.
  function automatic void note_move(int r, bit load, bit drop);
    if (load && in_flight[r] != 0) loads_met[r]++;
    if (drop && in_flight[r] > 1) drops_met[r]++;
    if (!load && !drop) return;
    foreach (delivered[r][i]) make_stale(r, delivered[r][i]);
    delivered[r].delete();
  endfunction

  function automatic void note_delivery(int r, int unsigned id, int unsigned moves);
    if (moves != ring_moves[r]) make_stale(r, id);
    else delivered[r].push_back(id);
  endfunction

  function automatic void note_in_flight();
    if (dut.push_valid) in_flight[int'(dut.push_ring)]++;
    if (dut.dec_valid && dut.dec_ready) in_flight[int'(dut.dec_ring)]--;
  endfunction

  function automatic cmd_t with_id(cmd_t c, int unsigned id);
    case (c[7:0])
      8'h02:   put(c, 1, 0, 32, id);
      8'h06:   put(c, 4, 0, 32, id);
      default: put(c, 13, 0, 32, id);
    endcase
    return c;
  endfunction

  function automatic void random_body(int length, ref cmd_t body[$]);
    body.delete();
    for (int p = 0; p < length; p++) begin
      int unsigned id;
      if (p > 0 && chance(10)) begin
        cmd_t fence;
        fence = '0;
        put(fence, 0, 0, 8, 8'h08);
        body.push_back(fence);
      end else begin
        id = next_id++;
        case (pick(0, 3))
          0, 1:    body.push_back(build_dma(id, chance(50)));
          2:       body.push_back(build_tmatmul(id));
          default: body.push_back(build_tmu(id));
        endcase
      end
    end
  endfunction

  function automatic int pushed_count(int jn);
    int count;
    count = 0;
    foreach (jobs[jn].ids[i]) count += info[jobs[jn].ids[i]].pushed;
    return count;
  endfunction

  // A burst of the ring requested or under way at the fetch port
  function automatic bit fetch_pending(int r);
    int ring;
    int slot;
    if (fetch_req.valid && slot_any(fetch_req.addr, ring, slot) && ring == r) return 1;
    for (int k = int'(fetch_delivered); k < fetch_log.size(); k++) begin
      if (fetch_log[k].ring == r) return 1;
    end
    return 0;
  endfunction

  // A read of the ring requested before its last move and not yet answered
  // in full. A read requested in the cycle of a move is seen one edge after
  // it, so the two edges after a move count as well.
  function automatic bit stale_read_due(int r);
    int ring;
    int slot;
    bit hit;
    if ($time < moved_at[r] + 4 || (dut.drop_valid && int'(dut.drop_ring) == r)) return 1;
    if (fetch_req.valid && fetch_req_seen) begin
      hit = slot_any(fetch_req.addr, ring, slot);
      if (hit && ring == r && req_moves != ring_moves[r]) return 1;
    end
    for (int k = int'(fetch_delivered); k < fetch_log.size(); k++) begin
      if (fetch_log[k].ring == r && fetch_log[k].moves != ring_moves[r]) return 1;
    end
    return 0;
  endfunction

  // The slots in use reach back to the fetch pointer, or to the oldest job
  // not fully issued if that is further back
  task automatic post_random_job(int r);
    cmd_t body[$];
    int   length;
    int   jn;
    int   used;
    length = pick(1, 6);
    used   = int'(16'(host_tail[r] - ring_status[r].fetch_ptr));
    foreach (plan[r][i]) begin
      if (pushed_count(plan[r][i]) != jobs[plan[r][i]].ids.size()) begin
        if (int'(16'(host_tail[r] - jobs[plan[r][i]].start)) > used) begin
          used = int'(16'(host_tail[r] - jobs[plan[r][i]].start));
        end
        break;
      end
    end
    if (used + length + 1 > ring_size(r)) return;
    random_body(length, body);
    post_body(r, body, jn, 1);
    plan[r].push_back(jn);
  endtask

  function automatic bit planned(int r, int jn);
    foreach (plan[r][i]) if (plan[r][i] == jn) return 1;
    return 0;
  endfunction

  // A stale command of a job still to run gets a new id in its slot, so that
  // the copy fetched after the move is told from the stale one
  task automatic renew(int r, int unsigned id);
    int          jn;
    int          slot;
    int unsigned fresh;
    cmd_info_t   ci;
    jn   = info[id].job;
    slot = info[id].index % ring_size(r);
    if (jn < 0 || !planned(r, jn)) return;
    if (!ring_mem[r].exists(slot) || cmd_id(ring_mem[r][slot]) != id) begin
      fail($sformatf("ring moves: slot %0d of ring %0d does not hold command %0d", slot, r, id));
      return;
    end
    fresh = next_id++;
    ring_mem[r][slot] = with_id(ring_mem[r][slot], fresh);
    ci = info[id];
    ci.stale = 0;
    info[fresh] = ci;
    // The old id leaves its job, so that the FENCE and job-order checks do
    // not wait for it
    info[id].job = -2;
    foreach (jobs[jn].ids[i]) if (jobs[jn].ids[i] == id) jobs[jn].ids[i] = fresh;
  endtask

  task automatic renew_stale(int r);
    foreach (stale_new[r][i]) renew(r, stale_new[r][i]);
    stale_new[r].delete();
  endtask

  // Place in the plan of the first job of ring r that has not started. The
  // jobs before it must have issued all their commands, the rest none.
  task automatic first_waiting(int r, string name, output int next);
    next = plan[r].size();
    foreach (plan[r][i]) begin
      int count;
      count = pushed_count(plan[r][i]);
      if (count != 0 && count != jobs[plan[r][i]].ids.size()) begin
        fail($sformatf("%s: job %0d of ring %0d stopped after %0d commands", name, plan[r][i], r,
                       count));
      end
      if (count == 0 && next == plan[r].size()) next = i;
      if (count != 0 && next != plan[r].size()) begin
        fail($sformatf("%s: job %0d of ring %0d ran before job %0d", name, plan[r][i], r,
                       plan[r][next]));
      end
    end
  endtask

  // Disable ring r, load its fetch pointer zero to four times, up to four
  // cycles apart, perhaps move its base, and enable it again
  task automatic move_ring(int r, string name);
    int          loads;
    int          next;
    int          pointer;
    int          origin;
    int unsigned first;
    int unsigned drops;
    int unsigned met_loads;
    int unsigned met_drops;
    bit          early;
    loads = pick(0, 4);
    moves_total++;
    ring_cfg[r].enable <= 1'b0;
    repeat (4) @(posedge clk);
    first = cycle;
    while (ring_status[r].running && cycle - first < STEP_LIMIT) @(posedge clk);
    if (ring_status[r].running) begin
      fail($sformatf("%s: ring %0d still running %0d cycles after its disable", name, r,
                     STEP_LIMIT));
      ring_cfg[r].enable <= 1'b1;
      return;
    end
    ring_off[r] = 1;
    drops     = ring_drops[r];
    met_loads = loads_met[r];
    met_drops = drops_met[r];

    // Time for a job fetched ahead to reach issue and be dropped. Half the
    // moves load at once after a drop, while later commands of the ring may
    // still wait behind a job of the other ring.
    early = chance(50);
    repeat (pick(0, 150)) begin
      if (early && ring_drops[r] != drops) break;
      @(posedge clk);
    end
    first_waiting(r, name, next);
    pointer = (next < plan[r].size()) ? jobs[plan[r][next]].start : int'(host_tail[r]);
    origin  = pointer;
    check_ptr(r, pointer, name, "before the loads");

    // Bursts of the ring may still be under way. The load is cleared only
    // before a gap, because the simulator was seen to keep the earlier of two
    // nonblocking writes of a signal made in one time step by successive
    // iterations of a loop.
    for (int k = 0; k < loads; k++) begin
      int target;
      int gap;
      target = next;
      if (next < plan[r].size() && chance(40)) target = pick(next, plan[r].size() - 1);
      if (target < plan[r].size()) pointer = jobs[plan[r][target]].start;
      ptr_value <= RING_PTR_W'(pointer);
      ptr_load  <= NUM_RINGS'(1 << r);
      @(posedge clk);
      gap = pick(0, 3);
      if (gap != 0 || k == loads - 1) begin
        ptr_load <= '0;
        repeat (gap) @(posedge clk);
      end
      moves_loads++;

      // Jobs between the old and the new pointer never run
      for (int i = next; i < target; i++) begin
        mark_stale(plan[r][next]);
        skipped_jobs.push_back(plan[r][next]);
        plan[r].delete(next);
        moves_skipped++;
      end
    end

    // Stale copies still on their way arrive before their slots change
    first = cycle;
    while (fetch_pending(r) && cycle - first < STEP_LIMIT) @(posedge clk);
    if (fetch_pending(r)) fail($sformatf("%s: disabled ring %0d still fetched", name, r));
    repeat (3) @(posedge clk);
    check_ptr(r, pointer, name, "after the loads");

    // A base write reaches the unit as a new base and a load of the pointer
    // read back. It waits for the ring's bursts, which the responder places
    // by the base, and a burst formed in its cycle is waited for after it.
    if (chance(30)) begin
      ring_cfg[r].base <= AXI_ADDR_W'(40'h10_0000_0000 + r * 40'h100_0000 + 64 * pick(0, 127));
      ptr_value <= ring_status[r].fetch_ptr;
      ptr_load  <= NUM_RINGS'(1 << r);
      @(posedge clk);
      ptr_load <= '0;
      repeat (3) @(posedge clk);
      first = cycle;
      while (fetch_pending(r) && cycle - first < STEP_LIMIT) @(posedge clk);
      if (fetch_pending(r)) fail($sformatf("%s: ring %0d fetched after its base write", name, r));
      check_ptr(r, pointer, name, "after a base write");
      moves_bases++;
    end

    moves_drops += ring_drops[r] - drops;
    if (loads_met[r] - met_loads >= 2) moves_multi++;
    if (drops_met[r] != met_drops && loads_met[r] != met_loads) moves_drop_load++;
    renew_stale(r);

    // Skipped slots lie below the pointer and may take other commands
    if (pointer != origin && chance(50)) begin
      for (int p = origin; p != pointer; p = (p + 1) % 65536) begin
        cmd_info_t   ci;
        int unsigned id;
        id           = next_id++;
        ci.ring      = r;
        ci.job       = -2;
        ci.pos       = 1;
        ci.fence_pos = -1;
        ci.index     = p;
        ci.stale     = 1;
        ci.pushed    = 0;
        ci.started   = 0;
        ci.completed = 0;
        info[id]     = ci;
        ring_mem[r][p%ring_size(r)] = build_dma(id, 0);
        moves_junk++;
      end
    end

    // A JOB may still be dropped in the cycle before the enable takes effect.
    // A read requested in the cycle of a late drop is answered after the
    // enable, and its commands are found stale only then, so their slots
    // are renewed once every such read has arrived. The read again after
    // the move comes behind it and takes the new ids.
    ring_off[r] = 0;
    ring_cfg[r].enable <= 1'b1;
    @(posedge clk);
    first = cycle;
    while (stale_read_due(r) && cycle - first < STEP_LIMIT) @(posedge clk);
    if (stale_read_due(r)) fail($sformatf("%s: ring %0d read from before its move never answered",
                                          name, r));
    renew_stale(r);
  endtask

  // Jobs on both rings with engines held at random, and ring moves
  task automatic test_ring_moves(int unsigned seed, int unsigned steps);
    string  name = "ring moves";
    process self;
    reset_all(6, 5);
    self = process::self();
    self.srandom(seed);
    for (int r = 0; r < NUM_RINGS; r++) begin
      plan[r].delete();
      delivered[r].delete();
      stale_new[r].delete();
      in_flight[r] = 0;
      loads_met[r] = 0;
      drops_met[r] = 0;
      ring_off[r]  = 0;
    end
    skipped_jobs.delete();
    moves_total     = 0;
    moves_loads     = 0;
    moves_bases     = 0;
    moves_drops     = 0;
    moves_stale     = 0;
    moves_multi     = 0;
    moves_drop_load = 0;
    moves_skipped   = 0;
    moves_junk      = 0;
    track_moves     = 1;
    for (int e = 0; e < NUM_ENG; e++) hold_until[e] = cycle + pick(0, 100);
    hold_random = 1;
    for (int n = 0; n < int'(steps); n++) begin
      int r;
      r = pick(0, NUM_RINGS - 1);
      if (n < 4 || chance(65)) post_random_job(r);
      else move_ring(r, name);
      repeat (pick(0, 60)) @(posedge clk);
    end
    hold_random = 0;
    for (int e = 0; e < NUM_ENG; e++) stall_engine[e] = 0;
    // Every job asks for the job interrupt, which only the jobs that run
    // may raise
    expect_job_irqs = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      expect_jobs_done[r] = plan[r].size();
      foreach (plan[r][i]) expect_job_irqs += jobs[plan[r][i]].irq;
    end
    wait_jobs(20000);
    track_moves = 0;

    // Every job left in the ring ran once, in ring order
    for (int r = 0; r < NUM_RINGS; r++) begin
      check_starts(r, plan[r], name);
      foreach (plan[r][i]) check_all_issued(plan[r][i]);
      check_ptr(r, host_tail[r], name, "at the end");
    end
    foreach (skipped_jobs[i]) begin
      if (job_seen(skipped_jobs[i])) begin
        fail($sformatf("%s: job %0d skipped by a load reached an engine", name, skipped_jobs[i]));
      end
    end
    $display("tb_cmd: %s: %0d moves, %0d loads, %0d base writes, %0d drops, %0d stale commands",
             name, moves_total, moves_loads, moves_bases, moves_drops, moves_stale);
    $display("tb_cmd: %s: %0d jobs skipped, %0d skipped slots rewritten", name, moves_skipped,
             moves_junk);
    $display("tb_cmd: %s: %0d moves with two or more loads over stale commands, %0d %s", name,
             moves_multi, moves_drop_load, "with a drop and a load over stale commands");
    if (moves_multi == 0) begin
      fail($sformatf("%s: seed %0d made no move with two or more loads over stale commands", name,
                     seed));
    end
    if (moves_skipped == 0) fail($sformatf("%s: seed %0d skipped no job", name, seed));
    check_counts(name);
  endtask

  // ==========================================================================
  // Fetch errors and ring moves
  // ==========================================================================
  localparam int unsigned CI_ROUNDS = 3;
  localparam int unsigned SWEEP_ROUNDS = 20;

  // Nothing left between the fetcher and issue, and no stale flag set
  task automatic check_idle(string name);
    if (busy || dut.fetch_busy || dut.dec_valid) begin
      fail($sformatf("%s: unit not idle (busy %0d, fetcher %0d, decoder %0d)", name, busy,
                     dut.fetch_busy, dut.dec_valid));
    end
    if (dut.u_stale.in_flight_r != 0 || dut.ring_stale != '0) begin
      fail($sformatf("%s: %0d commands in flight, stale flags %b", name, dut.u_stale.in_flight_r,
                     dut.ring_stale));
    end
  endtask

  function automatic bit any_pushed(int jn);
    foreach (jobs[jn].ids[i]) if (info[jobs[jn].ids[i]].pushed) return 1;
    return 0;
  endfunction

  // TMU copy and TMATMUL, and a second copy if length is 3, from region on
  function automatic void short_body(int length, int region, ref cmd_t body[$]);
    body.delete();
    body.push_back(build_tmu_at(next_id++, 0, raddr(region), raddr(region + 1)));
    body.push_back(build_mm_at(next_id++, 0, raddr(region + 2), raddr(region + 3)));
    if (length > 2) begin
      body.push_back(build_tmu_at(next_id++, 0, raddr(region + 4), raddr(region + 5)));
    end
  endfunction

  task automatic wait_errors_sent(int unsigned count, string name);
    int unsigned first;
    first = cycle;
    while (fetch_errors_sent < count && cycle - first < STEP_LIMIT) @(posedge clk);
    if (fetch_errors_sent != count) begin
      fail($sformatf("%s: %0d fetch errors sent, expected %0d", name, fetch_errors_sent, count));
    end
  endtask

  // Job A of ring 1 holds the DMA while job S of ring 0 (slots 0 to 2) is
  // fetched ahead. Ring 0 is disabled and its fetch pointer loaded with 0,
  // so S is stale. Job F is written at slots 0 to 3 and the ring enabled,
  // and the read of slot 3 fails once. The host disables the ring, writes F
  // again under new ids (F2) and enables it, and A is then released. S must
  // be dropped, F's error logged once F's JOB reaches issue, no command of S
  // or F may issue, and F2 must run once.
  task automatic test_error_behind_stale_copy();
    string       name = "fetch error behind a stale copy";
    cmd_t        body[$];
    int          job_a;
    int          job_s;
    int          job_f;
    int          job_f2;
    int          p;
    int          first;
    int unsigned sent;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(1, body, job_a);
    wait_offered(job_a, name);

    // S fetched ahead, then stale
    short_body(2, 2, body);
    post_body(0, body, job_s);
    wait_fetched(0, jobs[job_s].start, jobs[job_s].length, name);
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    p = jobs[job_s].start;
    check_ptr(0, p, name, "with S fetched ahead");
    load_ptr(0, p);
    mark_stale(job_s);
    expect_jobs_done[0]--;

    // F at S's slots, with a failing read of its last command
    host_tail[0] = p;
    short_body(3, 8, body);
    sent = fetch_errors_sent;
    err_slot_count[0][(p+3)%ring_size(0)] = 1;
    post_body(0, body, job_f);
    mark_stale(job_f);
    expect_jobs_done[0]--;
    expect_errs.push_back(entry(ERR_AXI_FETCH, 0, p + 3, slot_addr(0, p + 3), AXI_RESP_SLVERR));
    ring_cfg[0].enable <= 1'b1;
    wait_errors_sent(sent + 1, name);
    wait_stopped(0, name);
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    check_ptr(0, p, name, "after the fetch error");
    if (flight_count(0) != 6) begin
      fail($sformatf("%s: %0d commands of ring 0 in flight, expected S and three of F", name,
                     flight_count(0)));
    end

    // F2 at the same slots
    host_tail[0] = p;
    short_body(3, 14, body);
    post_body(0, body, job_f2);
    first = fetch_log.size();
    ring_cfg[0].enable <= 1'b1;
    wait_fetched(0, p, 4, name, first);
    repeat (20) @(posedge clk);
    if (seen_errs.size() != 0) fail($sformatf("%s: error logged while A ran", name));
    if (flight_count(0) != 10) begin
      fail($sformatf("%s: %0d commands of ring 0 in flight, expected S, three of F and F2", name,
                     flight_count(0)));
    end

    stall_engine[0] = 0;
    wait_jobs(5000);
    check_all_issued(job_a);
    check_all_issued(job_f2);
    if (any_pushed(job_s)) fail($sformatf("%s: a command of S issued", name));
    if (any_pushed(job_f)) fail($sformatf("%s: a command of F issued", name));
    check_starts(0, '{job_f2}, name);
    check_ptr(0, host_tail[0], name, "after F2");
    check_idle(name);
    check_counts(name);
  endtask

  // Job A of ring 1 holds the DMA while job F of ring 0 is fetched ahead,
  // and the read of F's slot 3 fails twice. After the first error the host
  // disables ring 0, with moved set loads its fetch pointer with the value
  // read, and enables it, so F is fetched again and fails again. When A
  // ends, each copy of F must be dropped with its error logged and no
  // command issued. Enabled again, the ring must run F once.
  task automatic test_two_errors(bit moved);
    string       name;
    cmd_t        body[$];
    int          job_a;
    int          job_f;
    int          p;
    int unsigned sent;
    name = moved ? "two fetch errors with a move between" : "two fetch errors of a held job";
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(1, body, job_a);
    wait_offered(job_a, name);

    p = int'(host_tail[0]);
    short_body(3, 8, body);
    sent = fetch_errors_sent;
    err_slot_count[0][(p+3)%ring_size(0)] = 2;
    post_body(0, body, job_f);
    expect_jobs_done[0]--;
    for (int k = 0; k < 2; k++) begin
      expect_errs.push_back(entry(ERR_AXI_FETCH, 0, p + 3, slot_addr(0, p + 3), AXI_RESP_SLVERR));
    end
    wait_errors_sent(sent + 1, name);
    wait_stopped(0, name);

    // Second fetch of F
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    check_ptr(0, p, name, "after the first error");
    if (moved) load_ptr(0, ring_status[0].fetch_ptr);
    ring_cfg[0].enable <= 1'b1;
    wait_errors_sent(sent + 2, name);
    wait_stopped(0, name);
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    if (flight_count(0) != 6) begin
      fail($sformatf("%s: %0d commands of ring 0 in flight, expected two copies of three", name,
                     flight_count(0)));
    end
    if (seen_errs.size() != 0) fail($sformatf("%s: error logged while A ran", name));

    // A ends and both copies reach issue
    stall_engine[0] = 0;
    wait_jobs(5000);
    if (any_pushed(job_f)) fail($sformatf("%s: a command of a failed copy of F issued", name));
    check_ptr(0, p, name, "after both errors");
    check_counts(name);

    // F from a third fetch
    expect_jobs_done[0]++;
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(5000);
    check_all_issued(job_a);
    check_all_issued(job_f);
    check_starts(0, '{job_f}, name);
    check_ptr(0, host_tail[0], name, "after F");
    check_idle(name);
    check_counts(name);
  endtask

  // Cycles in which a fetch error waits at the fetcher and its ring moves
  int unsigned ferr_wait_moves;

  always @(posedge clk) begin
    if (rst_n && ferr_offered && !ferr_taken &&
        issue_ring_move[ferr_offered_ring]) begin
      ferr_wait_moves++;
    end
  end

  // Place of a command in flight, or -1
  function automatic int flight_place(int r, int index);
    foreach (flight[i]) if (flight[i].ring == r && flight[i].index == index) return i;
    return -1;
  endfunction

  // Job A of ring 1 holds the DMA while job Y of ring 1 is fetched ahead,
  // and the read of Y's slot 3 fails, so Y's error is held at issue. Only
  // then is job B posted on ring 0, because with both rings posted the
  // round robin fetches ring 0 first and B's JOB would be ahead of Y's. B is
  // fetched ahead and the read of its slot 3 fails, so B's error waits at
  // the fetcher. Ring 0 is disabled and its fetch pointer loaded with B's
  // start while that error waits, B is written again under new ids (B2),
  // the ring is enabled and A released. Y's error and then B's must be
  // logged, B's at its stale JOB, no command of Y or B may issue, B2 must
  // run once and ring 1 must stay at Y's start.
  task automatic test_error_waits_move();
    string       name = "fetch error waiting through a ring move";
    cmd_t        body[$];
    int          job_a;
    int          job_y;
    int          job_b;
    int          job_b2;
    int          p0;
    int          p1;
    int          place_y;
    int          place_b;
    int unsigned sent;
    int unsigned moves_before;
    int unsigned stale_logs_before;
    int unsigned first;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(1, body, job_a);
    wait_offered(job_a, name);

    // Y fetched ahead, its error held
    p1 = int'(host_tail[1]);
    short_body(3, 2, body);
    sent = fetch_errors_sent;
    err_slot_count[1][(p1+3)%ring_size(1)] = 1;
    post_body(1, body, job_y);
    mark_stale(job_y);
    expect_jobs_done[1]--;
    expect_errs.push_back(entry(ERR_AXI_FETCH, 1, p1 + 3, slot_addr(1, p1 + 3), AXI_RESP_SLVERR));
    wait_errors_sent(sent + 1, name);
    wait_stopped(1, name);
    first = cycle;
    while (!held_ferr && cycle - first < STEP_LIMIT) @(posedge clk);
    if (!held_ferr || int'(held_ferr_ring) != 1 ||
        int'(held_ferr_index) != p1 + 3) begin
      fail($sformatf("%s: Y's error not held at issue", name));
    end

    // B fetched ahead, its error waiting at the fetcher
    p0 = int'(host_tail[0]);
    short_body(3, 8, body);
    err_slot_count[0][(p0+3)%ring_size(0)] = 1;
    post_body(0, body, job_b);
    mark_stale(job_b);
    expect_jobs_done[0]--;
    expect_errs.push_back(entry(ERR_AXI_FETCH, 0, p0 + 3, slot_addr(0, p0 + 3), AXI_RESP_SLVERR));
    wait_errors_sent(sent + 2, name);
    wait_stopped(0, name);
    repeat (5) @(posedge clk);
    if (!ferr_offered || int'(ferr_offered_ring) != 0 ||
        int'(ferr_offered_index) != p0 + 3 || !held_ferr ||
        int'(held_ferr_ring) != 1) begin
      fail($sformatf("%s: B's error not waiting at the fetcher behind Y's", name));
    end
    place_y = flight_place(1, p1);
    place_b = flight_place(0, p0);
    if (flight_count(1) != 3 || flight_count(0) != 3 || place_y < 0 || place_b < place_y) begin
      fail($sformatf("%s: %0d of ring 1 and %0d of ring 0 in flight, JOBs of Y and B at %0d, %0d",
                     name, flight_count(1), flight_count(0), place_y, place_b));
    end

    // Pointer load of ring 0 while B's error waits
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    check_ptr(0, p0, name, "after B's error");
    moves_before = ferr_wait_moves;
    load_ptr(0, p0);
    if (ferr_wait_moves == moves_before) begin
      fail($sformatf("%s: ring 0 not moved while B's error waited at the fetcher", name));
    end
    if (!ferr_offered || !dut.ring_stale[0]) begin
      fail($sformatf("%s: B's error no longer waiting, or B not stale, after the load", name));
    end

    // B2 at B's slots
    host_tail[0] = p0;
    short_body(3, 14, body);
    post_body(0, body, job_b2);
    ring_cfg[0].enable <= 1'b1;
    repeat (50) @(posedge clk);
    if (seen_errs.size() != 0) fail($sformatf("%s: error logged while A ran", name));
    if (!ferr_offered) fail($sformatf("%s: B's error taken while A ran", name));

    stall_engine[0] = 0;
    stale_logs_before = stale_error_logs;
    wait_jobs(5000);
    if (stale_error_logs != stale_logs_before + 1) begin
      fail($sformatf("%s: %0d errors logged at a stale JOB, expected B's alone", name,
                     stale_error_logs - stale_logs_before));
    end
    check_all_issued(job_a);
    check_all_issued(job_b2);
    if (any_pushed(job_y)) fail($sformatf("%s: a command of Y issued", name));
    if (any_pushed(job_b)) fail($sformatf("%s: a command of B issued", name));
    check_starts(0, '{job_b2}, name);
    check_starts(1, '{job_a}, name);
    check_ptr(0, host_tail[0], name, "after B2");
    check_ptr(1, p1, name, "after Y's error");
    check_idle(name);
    check_counts(name);
    $display("tb_cmd: %s: %0d cycles moved a ring under a waiting fetch error", name,
             ferr_wait_moves - moves_before);
  endtask

  task automatic post_random(int r, int length, output int jn);
    cmd_t body[$];
    random_body(length, body);
    post_body(r, body, jn);
  endtask

  // Job A of ring 1 holds the DMA while two jobs of each ring are fetched
  // ahead. Both rings are disabled, and when A ends the first JOB of ring 0
  // must be dropped at issue while ring 1's fetch pointer is loaded with its
  // own value in that cycle. No job fetched ahead may run, and new jobs
  // written at both fetch pointers must run once the rings are enabled.
  task automatic test_drop_and_load(int unsigned rounds);
    string       name = "drop of ring 0 and load of ring 1 in one cycle";
    int unsigned both_before;
    int unsigned first_cycle;
    both_before = both_moves;
    first_cycle = cycle;
    for (int unsigned k = 0; k < rounds; k++) begin
      cmd_t        body[$];
      int          job_a;
      int          jn;
      int          first;
      int          p0;
      int          p1;
      int unsigned start;
      reset_all(6, 6);
      stall_engine[0] = 1;
      body.push_back(build_dma_at(next_id++, 0, raddr(1)));
      post_body(1, body, job_a);
      wait_offered(job_a, name);
      first = jobs.size();
      for (int j = 0; j < 2; j++) begin
        post_random(0, pick(1, 4), jn);
        post_random(1, pick(1, 4), jn);
      end
      repeat (pick(60, 150)) @(posedge clk);
      if (!fetched(0, jobs[first].start, 1)) begin
        fail($sformatf("%s: round %0d, JOB of ring 0 not fetched ahead before the disable", name,
                       k));
      end
      ring_cfg[0].enable <= 1'b0;
      ring_cfg[1].enable <= 1'b0;
      repeat (3) @(posedge clk);
      for (int j = first; j < jobs.size(); j++) begin
        mark_stale(j);
        expect_jobs_done[jobs[j].ring]--;
      end

      // Both pointers at the first job fetched ahead of each ring
      p0 = jobs[first].start;
      p1 = jobs[first+1].start;
      check_ptr(0, p0, name, "before the drop");
      check_ptr(1, p1, name, "before the drop");

      // Release A with the echo armed
      ptr_value <= RING_PTR_W'(p1);
      echo_drop = 1;
      stall_engine[0] = 0;
      start = cycle;
      while (!(dut.drop_valid && dut.drop_ring == '0) && cycle - start < STEP_LIMIT) begin
        @(posedge clk);
      end
      if (!(dut.drop_valid && dut.drop_ring == '0)) begin
        fail($sformatf("%s: round %0d, no JOB of ring 0 dropped in %0d cycles", name, k,
                       STEP_LIMIT));
      end else if (int'(dut.dec_index) != p0) begin
        fail($sformatf("%s: round %0d, JOB of ring 0 dropped at %0d, expected %0d", name, k,
                       dut.dec_index, p0));
      end
      @(posedge clk);
      echo_drop = 0;
      repeat (5) @(posedge clk);
      check_ptr(0, p0, name, "after the drop");
      check_ptr(1, p1, name, "after the load");

      // New jobs at both pointers
      host_tail[0] = p0;
      host_tail[1] = p1;
      for (int j = 0; j < 2; j++) begin
        post_random(0, pick(1, 3), jn);
        post_random(1, pick(1, 3), jn);
      end
      // The burst size is taken from the tail one cycle after its write
      repeat (2) @(posedge clk);
      ring_cfg[0].enable <= 1'b1;
      ring_cfg[1].enable <= 1'b1;
      wait_jobs(20000);
      for (int j = 0; j < jobs.size(); j++) begin
        if (j < first || j >= first + 4) check_all_issued(j);
        else if (job_seen(j)) fail($sformatf("%s: job %0d fetched ahead ran", name, j));
      end
      check_idle(name);
      check_counts(name);
    end
    $display("tb_cmd: %s: %0d cycles moved both rings in %0d rounds, %0d cycles", name,
             both_moves - both_before, rounds, cycle - first_cycle);
    if (both_moves == both_before) fail($sformatf("%s: no cycle moved both rings", name));
  endtask

  // Jobs on both rings with slow engines. Once no job of ring 0 runs, ring 0
  // is disabled and its fetch pointer loaded with its own value, and the
  // unit is reset one to twelve cycles later. After the reset nothing may be
  // in flight or stale, and new jobs on both rings must run once each. About
  // two resets in five meet a stale flag, so rounds are added, up to four
  // times the number asked, until one has.
  task automatic test_reset_stale(int unsigned rounds);
    string       name = "reset with stale commands in flight";
    int unsigned stale_at_reset;
    int unsigned first_cycle;
    int unsigned done;
    stale_at_reset = 0;
    first_cycle = cycle;
    done = 0;
    for (int unsigned k = 0; k < rounds || (stale_at_reset == 0 && k < 4 * rounds); k++) begin
      int          jn;
      int          p;
      int unsigned start;
      reset_all(6, 6);
      slow = pick(0, 20);
      for (int j = 0; j < 4; j++) begin
        post_random(1, pick(1, 4), jn);
        post_random(0, pick(1, 3), jn);
      end
      repeat (pick(20, 80)) @(posedge clk);
      ring_cfg[0].enable <= 1'b0;
      @(posedge clk);
      start = cycle;
      while (ring_status[0].running && cycle - start < STEP_LIMIT) @(posedge clk);
      if (ring_status[0].running) fail($sformatf("%s: ring 0 still running", name));
      for (int j = 0; j < jobs.size(); j++) begin
        if (jobs[j].ring == 0 && !job_seen(j)) mark_stale(j);
      end
      p = int'(ring_status[0].fetch_ptr);
      ptr_value <= RING_PTR_W'(p);
      ptr_load  <= NUM_RINGS'(1);
      @(posedge clk);
      ptr_load <= '0;
      repeat (pick(1, 12)) @(posedge clk);
      if (dut.ring_stale[0]) stale_at_reset++;

      // The reset is raised before reset_all clears the bookkeeping, so that
      // no command issued in between is taken for an unknown one
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      reset_all(6, 6);
      check_idle(name);
      for (int j = 0; j < 3; j++) begin
        post_random(0, pick(1, 3), jn);
        post_random(1, pick(1, 3), jn);
      end
      wait_jobs(20000);
      for (int j = 0; j < jobs.size(); j++) check_all_issued(j);
      check_idle(name);
      check_counts(name);
      done++;
    end
    $display("tb_cmd: %s: %0d of %0d resets met a stale flag, %0d cycles", name, stale_at_reset,
             done, cycle - first_cycle);
    if (stale_at_reset == 0) fail($sformatf("%s: no reset met a stale flag", name));
  endtask

  // ==========================================================================
  // Ring enabled again during a fetch error abort
  // ==========================================================================
  localparam int unsigned REENABLE_HOLD = 400;

  int unsigned abort_ends;
  int unsigned abort_end_cycle;
  int unsigned host_restarts;

  always @(posedge clk) begin
    if (rst_n && abort_done) begin
      abort_ends++;
      abort_end_cycle = cycle;
    end
  end

  // One cycle of the host, which disables a stopped ring 0 and enables it
  // again once the enable has been low for two cycles
  task automatic host_step();
    @(posedge clk);
    if (ring_status[0].stopped && ring_cfg[0].enable) begin
      ring_cfg[0].enable <= 1'b0;
      repeat (2) @(posedge clk);
      ring_cfg[0].enable <= 1'b1;
      host_restarts++;
      $display("tb_cmd: ring 0 stopped and enabled again at cycle %0d", cycle);
    end
  endtask

  // First burst of the log from entry from on that begins in a slot of a job
  function automatic int burst_in(int jn, int from);
    int r;
    r = jobs[jn].ring;
    for (int k = from; k < fetch_log.size(); k++) begin
      int offset;
      offset = (fetch_log[k].slot - jobs[jn].start % ring_size(r) + ring_size(r)) % ring_size(r);
      if (fetch_log[k].ring == r && offset < jobs[jn].length) return k;
    end
    return -1;
  endfunction

  // Job J of ring 0 (slots 0 to 14, DMA loads and stores) starts with its
  // first ten slots posted, while the DMA holds every command it starts. The
  // rest of J is posted and the read of slot 10 fails, so J is aborted. Once
  // the ring reads stopped the host disables it, posts job K behind J and
  // enables it again, and the DMA keeps the abort going for 400 more cycles.
  // With again set a second read of slot 10 fails as well, and the host
  // enables the ring again whenever it stops. J must not run again or
  // be counted, and J's abort must be the only one. Every fetch error sent
  // must be logged, the fetch pointer must have reached J's end shortly
  // after the abort, and K must run once. The pointer monitor keeps it from
  // passing J's end before K starts.
  task automatic test_ferr_reenable(bit again);
    string       name;
    cmd_t        body[$];
    int          job_j;
    int          job_k;
    int          bad_index;
    int          first;
    int          reread;
    int          pointer;
    int unsigned sent;
    int unsigned ends;
    int unsigned start;
    int unsigned stop_cycle;
    int unsigned enable_cycle;
    int unsigned reread_cycle;
    bit          done;
    name = again ? "ring enabled during a fetch error abort, failing again" :
                   "ring enabled during a fetch error abort";
    reset_all(6, 6);
    host_restarts = 0;
    hold_release = 1;

    // J posted up to its failing slot
    bad_index = int'(host_tail[0]) + 10;
    for (int n = 0; n < 14; n++) body.push_back(build_dma_at(next_id++, n % 2, raddr(n + 1)));
    post_body(0, body, job_j, 0, 10);
    expect_jobs_done[0]--;
    wait_offered(job_j, name);

    // The rest of J, with a failing read of slot 10
    sent = fetch_errors_sent;
    ends = abort_ends;
    err_slot_count[0][bad_index%ring_size(0)] = again ? 2 : 1;
    set_tail(0, job_end(job_j));
    wait_errors_sent(sent + 1, name);
    wait_stopped(0, name);
    stop_cycle = cycle;

    // The host restarts the ring with K posted behind J
    ring_cfg[0].enable <= 1'b0;
    repeat (2) @(posedge clk);
    if (!abort) fail($sformatf("%s: J not aborted by its fetch error", name));
    short_body(2, 16, body);
    post_body(0, body, job_k);
    first = fetch_log.size();
    ring_cfg[0].enable <= 1'b1;
    enable_cycle = cycle;
    @(posedge clk);
    if (abort_ends != ends) fail($sformatf("%s: abort ended before the ring was enabled", name));

    // The abort is held with the ring enabled
    reread = -1;
    reread_cycle = 0;
    for (int n = 0; n < int'(REENABLE_HOLD); n++) begin
      host_step();
      if (reread < 0) begin
        reread = burst_in(job_j, first);
        if (reread >= 0) reread_cycle = cycle;
      end
    end
    if (abort_ends != ends || !abort) begin
      fail($sformatf("%s: abort ended while the DMA held its commands", name));
    end
    if (reread >= 0) begin
      $display("tb_cmd: %s: stopped at cycle %0d, enabled at %0d, J's slots read again by %0d",
               name, stop_cycle, enable_cycle, reread_cycle);
    end else begin
      $display("tb_cmd: %s: stopped at cycle %0d, enabled at %0d, J's slots not read again",
               name, stop_cycle, enable_cycle);
    end

    // The DMA lets its commands go and the abort ends
    hold_release = 0;
    start = cycle;
    while (abort_ends == ends && cycle - start < STEP_LIMIT) host_step();
    if (abort_ends == ends) begin
      fail($sformatf("%s: abort did not end in %0d cycles", name, STEP_LIMIT));
    end else begin
      $display("tb_cmd: %s: abort ended at cycle %0d", name, abort_end_cycle);
    end
    if (ring_status[0].jobs_done != 0) fail($sformatf("%s: J counted", name));
    repeat (PTR_SLACK) @(posedge clk);
    pointer = int'(ring_status[0].fetch_ptr);
    if (ahead(job_end(job_j), pointer) || ahead(pointer, job_end(job_k))) begin
      fail($sformatf("%s: fetch pointer %0d after the abort, expected %0d", name, pointer,
                     job_end(job_j)));
    end

    // K runs, with the ring enabled again after any later stop
    start = cycle;
    do begin
      host_step();
      done = !busy && !dut.fetch_busy && ring_status[0].jobs_done == expect_jobs_done[0];
    end while (!done && cycle - start < 5000);
    if (!done) begin
      fail($sformatf("%s: jobs did not finish, ring 0 counted %0d of %0d", name,
                     ring_status[0].jobs_done, expect_jobs_done[0]));
    end
    repeat (30) @(posedge clk);

    for (int unsigned n = sent; n < fetch_errors_sent; n++) begin
      expect_errs.push_back(entry(ERR_AXI_FETCH, 0, bad_index, slot_addr(0, bad_index),
                                  AXI_RESP_SLVERR));
    end
    if (abort_ends != ends + 1) begin
      fail($sformatf("%s: %0d aborts, expected J's alone", name, abort_ends - ends));
    end
    // No command of J after its abort, and none from the failed slot on
    foreach (jobs[job_j].ids[i]) begin
      int unsigned id;
      id = jobs[job_j].ids[i];
      if (push_cycle.exists(id) && push_cycle[id] > abort_end_cycle) begin
        fail($sformatf("%s: command of J at slot %0d issued at cycle %0d, after the abort", name,
                       info[id].index, push_cycle[id]));
      end else if (info[id].index >= bad_index && info[id].pushed) begin
        fail($sformatf("%s: command of J at slot %0d issued", name, info[id].index));
      end
    end
    check_all_issued(job_k);
    check_starts(0, '{job_j, job_k}, name);
    check_ptr(0, host_tail[0], name, "after K");
    check_idle(name);
    check_counts(name);
    $display("tb_cmd: %s: %0d fetch errors sent, %0d restarts, K %s", name,
             fetch_errors_sent - sent, host_restarts,
             port_seen.exists(jobs[job_k].ids[0]) ?
             $sformatf("offered at cycle %0d", port_seen[jobs[job_k].ids[0]]) : "never offered");
  endtask

  // ==========================================================================
  // Fetch errors held behind other errors and moves
  // ==========================================================================
  // Places in job_pops of the JOBs of ring r at a ring pointer, in order
  function automatic void pops_at(int r, int index, ref int places[$]);
    places.delete();
    foreach (job_pops[i]) begin
      if (job_pops[i].ring == r && 16'(job_pops[i].index) == 16'(index)) places.push_back(i);
    end
  endfunction

  // Push numbers of the commands of ring r at a ring pointer, in order
  function automatic void pushes_at(int r, int index, ref int unsigned seqs[$]);
    seqs.delete();
    foreach (push_log[i]) begin
      if (push_log[i].ring == r && 16'(push_log[i].index) == 16'(index)) begin
        seqs.push_back(push_log[i].seq);
      end
    end
  endfunction

  function automatic bit in_flight_seq(int unsigned seq);
    foreach (flight[i]) if (flight[i].seq == seq) return 1;
    return 0;
  endfunction

  function automatic bit logged_at(int place);
    foreach (err_jobs[i]) if (err_jobs[i] == place) return 1;
    return 0;
  endfunction

  // Entry n of the log must follow the JOB of the given copy (0 the first)
  // of the job of ring r at start leaving issue
  task automatic check_logged_at(int n, int r, int start, int copy, string name);
    int places[$];
    pops_at(r, start, places);
    if (n >= err_jobs.size()) begin
      fail($sformatf("%s: error entry %0d not logged", name, n));
    end else if (copy >= places.size()) begin
      fail($sformatf("%s: %0d JOBs of ring %0d at %0d left issue, entry %0d expected at JOB %0d",
                     name, places.size(), r, start, n, copy));
    end else if (err_jobs[n] != places[copy]) begin
      fail($sformatf("%s: entry %0d logged after JOB %0d to leave issue, expected %0d (ring %0d at %0d, copy %0d)",
                     name, n, err_jobs[n], places[copy], r, start, copy));
    end
  endtask

  // Job A of ring 1 holds the DMA while job F of ring 0 is fetched ahead,
  // and the read of F's slot 3 fails twice. After the first error the host
  // clears and sets ring 0's enable, so F is fetched again and fails again.
  // Only then does the host disable ring 0 and load its fetch pointer with
  // F's start, so both copies are stale when they reach issue. When A ends
  // each copy must be dropped with its error logged at its own JOB, and
  // with good memory F must run once once the ring is enabled.
  task automatic test_ferr_move_after();
    string       name = "second fetch error of a held job, ring moved after it";
    cmd_t        body[$];
    int          job_a;
    int          job_f;
    int          p;
    int          first;
    int          places[$];
    int unsigned copies[$];
    int unsigned sent;
    int unsigned load_cycle;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(1, body, job_a);
    wait_offered(job_a, name);

    p = int'(host_tail[0]);
    short_body(3, 8, body);
    sent = fetch_errors_sent;
    err_slot_count[0][(p+3)%ring_size(0)] = 2;
    post_body(0, body, job_f);
    expect_jobs_done[0]--;
    for (int k = 0; k < 2; k++) begin
      expect_errs.push_back(entry(ERR_AXI_FETCH, 0, p + 3, slot_addr(0, p + 3), AXI_RESP_SLVERR));
    end
    wait_errors_sent(sent + 1, name);
    wait_stopped(0, name);

    // Enable toggled with no move
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    check_ptr(0, p, name, "after the first error");
    first = fetch_log.size();
    ring_cfg[0].enable <= 1'b1;
    wait_errors_sent(sent + 2, name);
    wait_stopped(0, name);
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    if (burst_at(0, p, first) < 0) fail($sformatf("%s: F not fetched again after the enable", name));

    // Both copies wait behind A with their errors unlogged
    pushes_at(0, p, copies);
    if (copies.size() != 2 || !in_flight_seq(copies[0]) || !in_flight_seq(copies[1])) begin
      fail($sformatf("%s: %0d JOBs of F pushed, expected two in flight", name, copies.size()));
    end
    if (seen_errs.size() != 0) fail($sformatf("%s: error logged while A ran", name));

    // The move, after the second error
    load_ptr(0, ring_status[0].fetch_ptr);
    load_cycle = cycle;
    check_ptr(0, p, name, "after the load");
    if (ferr_log.size() != 2 || ferr_log[1].cycle >= load_cycle) begin
      fail($sformatf("%s: %0d errors sent before the load, expected 2", name, ferr_log.size()));
    end
    foreach (copies[i]) begin
      if (!in_flight_seq(copies[i]) || copies[i] >= moved_before[0]) begin
        fail($sformatf("%s: JOB of copy %0d of F left issue or not stale after the load", name, i));
      end
    end
    pops_at(0, p, places);
    if (places.size() != 0 || seen_errs.size() != 0) begin
      fail($sformatf("%s: F's JOB reached issue before the load", name));
    end

    // A ends and both copies reach issue
    stall_engine[0] = 0;
    wait_jobs(5000);
    if (any_pushed(job_f)) fail($sformatf("%s: a command of a failed copy of F issued", name));
    check_ptr(0, p, name, "after both errors");
    check_counts(name);
    check_logged_at(0, 0, p, 0, name);
    check_logged_at(1, 0, p, 1, name);
    check_idle(name);

    // F from a third fetch
    expect_jobs_done[0]++;
    ring_cfg[0].enable <= 1'b1;
    wait_jobs(5000);
    check_all_issued(job_a);
    check_all_issued(job_f);
    check_starts(0, '{job_f}, name);
    check_ptr(0, host_tail[0], name, "after F");
    check_idle(name);
    check_counts(name);
  endtask

  // Job X of ring 0 holds the DMA. Job G of ring 1 is fetched ahead, then
  // job F of ring 0 behind it, and the read of F's slot 3 fails, so F's
  // error is held. The host disables ring 1, loads its fetch pointer with
  // G's start, so the copy of G in flight is stale, and enables it again.
  // G is fetched again and the read of its slot 2 fails, while F's error is
  // still unlogged. The host then disables ring 1 and loads its pointer
  // once more, after that error. When X ends, the stale copy of G must be
  // dropped without an entry, F's error logged at F's JOB and G's at the
  // JOB of G's second copy, and nothing of F or G may issue. Enabled again
  // with good memory, F and G must run once each.
  task automatic test_ferr_other_ring();
    string       name = "fetch error of the other ring behind a held one";
    cmd_t        body[$];
    int          job_x;
    int          job_g;
    int          job_f;
    int          g;
    int          f;
    int          first;
    int          places_g[$];
    int          places_f[$];
    int unsigned copies_g[$];
    int unsigned copies_f[$];
    int unsigned sent;
    int unsigned load_cycle;
    reset_all(6, 6);
    stall_engine[0] = 1;
    body.push_back(build_dma_at(next_id++, 0, raddr(1)));
    post_body(0, body, job_x);
    wait_offered(job_x, name);

    // G fetched ahead, then F with its error held
    g = int'(host_tail[1]);
    short_body(3, 2, body);
    post_body(1, body, job_g);
    wait_fetched(1, g, jobs[job_g].length, name);
    f = int'(host_tail[0]);
    short_body(3, 8, body);
    sent = fetch_errors_sent;
    err_slot_count[0][(f+3)%ring_size(0)] = 1;
    post_body(0, body, job_f);
    expect_jobs_done[0]--;
    expect_errs.push_back(entry(ERR_AXI_FETCH, 0, f + 3, slot_addr(0, f + 3), AXI_RESP_SLVERR));
    wait_errors_sent(sent + 1, name);
    wait_stopped(0, name);
    ring_cfg[0].enable <= 1'b0;
    repeat (5) @(posedge clk);
    check_ptr(0, f, name, "after F's error");
    pushes_at(1, g, copies_g);
    pushes_at(0, f, copies_f);
    if (copies_g.size() != 1 || copies_f.size() != 1 || copies_g[0] > copies_f[0]) begin
      fail($sformatf("%s: JOBs of G and F not pushed once each, G first", name));
    end

    // First move of ring 1, then G fails on its second fetch
    ring_cfg[1].enable <= 1'b0;
    repeat (5) @(posedge clk);
    check_ptr(1, g, name, "with G fetched ahead");
    load_ptr(1, g);
    err_slot_count[1][(g+2)%ring_size(1)] = 1;
    expect_jobs_done[1]--;
    expect_errs.push_back(entry(ERR_AXI_FETCH, 1, g + 2, slot_addr(1, g + 2), AXI_RESP_SLVERR));
    first = fetch_log.size();
    ring_cfg[1].enable <= 1'b1;
    wait_errors_sent(sent + 2, name);
    wait_stopped(1, name);
    ring_cfg[1].enable <= 1'b0;
    repeat (5) @(posedge clk);
    if (burst_at(1, g, first) < 0) fail($sformatf("%s: G not fetched again after the load", name));

    // G's error waits behind F's: both unlogged, F's JOB ahead of G's copy
    pushes_at(1, g, copies_g);
    if (seen_errs.size() != 0) fail($sformatf("%s: error logged while X ran", name));
    if (copies_g.size() != 2 || !in_flight_seq(copies_g[0]) || !in_flight_seq(copies_g[1]) ||
        !in_flight_seq(copies_f[0]) || copies_g[1] < copies_f[0] || copies_g[0] >= moved_before[1] ||
        copies_g[1] < moved_before[1]) begin
      fail($sformatf("%s: JOBs in flight are not G stale, F and G's second copy, in that order",
                     name));
    end

    // Second move of ring 1, after G's error
    load_ptr(1, g);
    load_cycle = cycle;
    check_ptr(1, g, name, "after the second load");
    if (ferr_log.size() != 2 || ferr_log[1].ring != 1 || ferr_log[1].cycle >= load_cycle) begin
      fail($sformatf("%s: G's error not sent before the second load", name));
    end
    if (!in_flight_seq(copies_g[1]) || copies_g[1] >= moved_before[1]) begin
      fail($sformatf("%s: G's second copy left issue or not stale after the second load", name));
    end
    pops_at(1, g, places_g);
    pops_at(0, f, places_f);
    if (places_g.size() != 0 || places_f.size() != 0 || seen_errs.size() != 0) begin
      fail($sformatf("%s: a JOB of G or F reached issue before the second load", name));
    end

    // X ends
    stall_engine[0] = 0;
    wait_jobs(5000);
    if (any_pushed(job_f)) fail($sformatf("%s: a command of F issued", name));
    if (any_pushed(job_g)) fail($sformatf("%s: a command of G issued", name));
    check_ptr(0, f, name, "after X");
    check_ptr(1, g, name, "after X");
    check_counts(name);
    check_logged_at(0, 0, f, 0, name);
    check_logged_at(1, 1, g, 1, name);
    pops_at(1, g, places_g);
    pops_at(0, f, places_f);
    if (places_g.size() != 2 || places_f.size() != 1) begin
      fail($sformatf("%s: %0d JOBs of G and %0d of F left issue, expected 2 and 1", name,
                     places_g.size(), places_f.size()));
    end else begin
      if (logged_at(places_g[0])) fail($sformatf("%s: error logged at G's stale copy", name));
      if (places_g[0] > places_f[0]) fail($sformatf("%s: G's first JOB left issue after F's", name));
    end
    check_idle(name);

    // Both rings enabled with good memory
    expect_jobs_done[0]++;
    expect_jobs_done[1]++;
    ring_cfg[0].enable <= 1'b1;
    ring_cfg[1].enable <= 1'b1;
    wait_jobs(5000);
    check_all_issued(job_x);
    check_all_issued(job_f);
    check_all_issued(job_g);
    check_starts(0, '{job_x, job_f}, name);
    check_starts(1, '{job_g}, name);
    check_ptr(0, host_tail[0], name, "after F");
    check_ptr(1, host_tail[1], name, "after G");
    check_idle(name);
    check_counts(name);
  endtask

  // Job J of ring 0 (slots 1 to 15, DMA loads and stores) is read from
  // slot 1, so that its first burst holds the JOB and slot 5. The beat of
  // slot 5 is held until J's first command is offered at the DMA, and then
  // fails with DECERR, so J has started and is aborted. The DMA holds every
  // command it starts. Once the ring's reads stop the host disables ring 0,
  // posts job K on ring 1 and enables ring 0 again, and the abort is held
  // for 400 more cycles. J must not run again or be counted, its abort must
  // be the only one, each fetch error must be logged once, RING_0_FETCH must
  // never move back and must stand at J's end within PTR_SLACK cycles of the
  // abort's end, and K must run once.
  task automatic test_ferr_reenable_first();
    string       name = "ring enabled during the abort of a fetch error in the JOB's burst";
    cmd_t        body[$];
    int          job_j;
    int          job_k;
    int          bad_index;
    int          head;
    int          pointer;
    int unsigned sent;
    int unsigned ends;
    int unsigned start;
    bit          done;
    reset_all(6, 6);
    host_restarts = 0;
    hold_release  = 1;
    ferr_resp     = AXI_RESP_DECERR;
    ring_cfg[0].enable <= 1'b0;
    repeat (2) @(posedge clk);
    load_ptr(0, 1);
    set_tail(0, 1);
    ring_cfg[0].enable <= 1'b1;
    @(posedge clk);

    // J, with slot 5 held until J has started
    bad_index = 5;
    for (int n = 0; n < 14; n++) body.push_back(build_dma_at(next_id++, n % 2, raddr(n + 1)));
    sent = fetch_errors_sent;
    ends = abort_ends;
    err_slot_count[0][bad_index] = 1;
    hold_ring  = 0;
    hold_slot  = bad_index;
    hold_id    = cmd_id(body[0]);
    hold_limit = cycle + STEP_LIMIT;
    hold_beat  = 1;
    head = fetch_log.size();
    post_body(0, body, job_j);
    expect_jobs_done[0]--;
    wait_errors_sent(sent + 1, name);
    hold_beat = 0;
    if (!(head < fetch_log.size() && fetch_log[head].ring == 0 && fetch_log[head].slot == 1 &&
          fetch_log[head].cmds > bad_index - 1)) begin
      fail($sformatf("%s: J's first burst does not hold its JOB and slot %0d", name, bad_index));
    end
    if (!id_offered(hold_id)) fail($sformatf("%s: J not started at its fetch error", name));
    wait_stopped(0, name);

    // The host restarts ring 0 and posts K on ring 1
    ring_cfg[0].enable <= 1'b0;
    repeat (2) @(posedge clk);
    if (!abort) fail($sformatf("%s: J not aborted by its fetch error", name));
    short_body(2, 16, body);
    post_body(1, body, job_k);
    ring_cfg[0].enable <= 1'b1;
    @(posedge clk);

    // The abort is held with the ring enabled
    for (int n = 0; n < int'(REENABLE_HOLD); n++) host_step();
    if (abort_ends != ends || !abort) begin
      fail($sformatf("%s: abort ended while the DMA held its commands", name));
    end

    // The DMA lets its commands go and the abort ends
    hold_release = 0;
    start = cycle;
    while (abort_ends == ends && cycle - start < STEP_LIMIT) host_step();
    if (abort_ends == ends) fail($sformatf("%s: abort did not end in %0d cycles", name, STEP_LIMIT));
    repeat (PTR_SLACK) @(posedge clk);
    pointer = int'(ring_status[0].fetch_ptr);
    if (pointer != job_end(job_j)) begin
      fail($sformatf("%s: fetch pointer %0d after the abort, expected %0d", name, pointer,
                     job_end(job_j)));
    end

    // K runs, with ring 0 enabled again after any later stop
    start = cycle;
    do begin
      host_step();
      done = !busy && !dut.fetch_busy && ring_status[1].jobs_done == expect_jobs_done[1];
    end while (!done && cycle - start < 5000);
    if (!done) fail($sformatf("%s: K did not run", name));
    repeat (30) @(posedge clk);

    for (int unsigned n = sent; n < fetch_errors_sent; n++) begin
      expect_errs.push_back(entry(ERR_AXI_FETCH, 0, bad_index, slot_addr(0, bad_index),
                                  AXI_RESP_DECERR));
    end
    if (abort_ends != ends + 1) begin
      fail($sformatf("%s: %0d aborts, expected J's alone", name, abort_ends - ends));
    end
    foreach (jobs[job_j].ids[i]) begin
      int unsigned id;
      id = jobs[job_j].ids[i];
      if (push_cycle.exists(id) && push_cycle[id] > abort_end_cycle) begin
        fail($sformatf("%s: command of J at slot %0d issued at cycle %0d, after the abort", name,
                       info[id].index, push_cycle[id]));
      end else if (info[id].index >= bad_index && info[id].pushed) begin
        fail($sformatf("%s: command of J at slot %0d issued", name, info[id].index));
      end
    end
    check_all_issued(job_k);
    check_starts(0, '{job_j}, name);
    check_starts(1, '{job_k}, name);
    check_ptr(0, job_end(job_j), name, "after K");
    check_ptr(1, host_tail[1], name, "after K");
    check_idle(name);
    check_counts(name);
    $display("tb_cmd: %s: %0d fetch errors sent, %0d restarts", name, fetch_errors_sent - sent,
             host_restarts);
  endtask

  // ==========================================================================
  // Failed JOB met by a held error
  // ==========================================================================
  // X runs on ring 0 with the DMA held, and A behind it fails on a body read,
  // so that A's error is held until A's JOB reaches issue at the end of X. B
  // on ring 1 fails on its JOB, which is logged at once. The time between the
  // release of X and the post of B is swept five times over the rounds, so
  // that in some of them both errors fall due in one cycle. Each must be
  // logged once in every round.
  localparam int unsigned MEET_ROUNDS = 100;
  localparam int unsigned MEET_SPAN   = 20;  // offsets of X's release against B's post
  localparam int unsigned MEET_LEAD   = 12;
  localparam int unsigned MEET_NEAR   = 2;  // cycles between A's JOB and B's last beat

  task automatic test_ferr_log_meet();
    string name = "failed JOB met by a held error";
    int    near;
    near = 0;
    for (int k = 0; k < int'(MEET_ROUNDS); k++) begin
      cmd_t        body[$];
      int          job_x;
      int          job_a;
      int          job_b;
      int          a;
      int          b;
      int          offset;
      int          places[$];
      int unsigned sent;
      err_entry_t  want[2];
      int          found[2];
      reset_all(6, 6);

      // X started, A's error held
      stall_engine[0] = 1;
      body.delete();
      body.push_back(build_dma_at(next_id++, 0, raddr(1)));
      post_body(0, body, job_x);
      wait_offered(job_x, name);
      a = int'(host_tail[0]);
      short_body(3, 8, body);
      sent = fetch_errors_sent;
      err_slot_count[0][(a + 2) % ring_size(0)] = 1;
      post_body(0, body, job_a);
      expect_jobs_done[0]--;
      wait_errors_sent(sent + 1, name);
      wait_stopped(0, name);
      ring_cfg[0].enable <= 1'b0;

      // B fails on its JOB, posted up to MEET_LEAD cycles after X is released
      // or X released after B is posted
      offset = k % int'(MEET_SPAN) - int'(MEET_LEAD);
      if (offset < 0) begin
        stall_engine[0] = 0;
        repeat (-offset) @(posedge clk);
      end
      b = int'(host_tail[1]);
      short_body(2, 16, body);
      err_slot_count[1][b % ring_size(1)] = 1;
      post_body(1, body, job_b);
      expect_jobs_done[1]--;
      repeat (offset) @(posedge clk);
      stall_engine[0] = 0;
      wait_errors_sent(sent + 2, name);
      wait_stopped(1, name);
      ring_cfg[1].enable <= 1'b0;
      wait_jobs(5000);

      // One entry of each error, in either order
      want[0] = entry(ERR_AXI_FETCH, 0, a + 2, slot_addr(0, a + 2), AXI_RESP_SLVERR);
      want[1] = entry(ERR_AXI_FETCH, 1, b, slot_addr(1, b), AXI_RESP_SLVERR);
      found = '{0, 0};
      foreach (seen_errs[i]) begin
        if (seen_errs[i] === want[0]) found[0]++;
        else if (seen_errs[i] === want[1]) found[1]++;
        else fail($sformatf("%s: round %0d, entry %p not expected", name, k, seen_errs[i]));
      end
      if (found[0] != 1 || found[1] != 1) begin
        fail($sformatf("%s: round %0d, A's error logged %0d times and B's %0d times", name, k,
                       found[0], found[1]));
      end
      if (any_pushed(job_a) || any_pushed(job_b)) begin
        fail($sformatf("%s: round %0d, a command of A or B issued", name, k));
      end
      check_all_issued(job_x);
      check_ptr(0, a, name, "after X");
      check_ptr(1, b, name, "after B's error");
      if (ring_status[0].jobs_done != 1 || ring_status[1].jobs_done != 0) begin
        fail($sformatf("%s: round %0d, jobs done %0d and %0d, expected 1 and 0", name, k,
                       ring_status[0].jobs_done, ring_status[1].jobs_done));
      end
      check_idle(name);

      pops_at(0, a, places);
      if (places.size() == 1 && ferr_log.size() == 2) begin
        int gap;
        gap = int'(job_pops[places[0]].cycle) - int'(ferr_log[1].cycle);
        if (gap >= -int'(MEET_NEAR) && gap <= int'(MEET_NEAR)) near++;
      end
    end
    $display("tb_cmd: %s: %0d of %0d rounds with A's JOB within %0d cycles of B's error", name,
             near, MEET_ROUNDS, MEET_NEAR);
    if (near == 0) fail($sformatf("%s: A's JOB never met B's error", name));
  endtask

  // ==========================================================================
  // Random fetch errors
  // ==========================================================================
  // Jobs of random length on both rings, with engines held at random so that
  // jobs are fetched ahead. About a third of the jobs carry a failing read
  // (SLVERR or DECERR) on one slot, the JOB included, and a quarter of those
  // fail on a second read as well. The host below disables a stopped ring and
  // enables it again after a random time, toggles the enables on its own and
  // at times writes the fetch pointer of a disabled, idle ring, either with
  // its value or past a job that failed, which the host then gives up.
  //
  // An error counts only on a read that reaches the fetcher, and an error on
  // any other read must not be logged. A read is discarded when an earlier
  // read fails (every burst of any ring requested by then), when its ring
  // moves (a pointer load or a JOB dropped at issue) or when its job is
  // skipped at the end of an abort. The commands of a burst past the end of
  // the job it begins in are dropped as well. A failed read is taken with the
  // last beat of its command, which is also the cycle in which the unit
  // pushes a good command, so a move in that cycle discards it. Every command
  // that reaches the fetcher must be pushed, in order, and no other.
  localparam int unsigned RND_SEED   = 5;
  localparam int unsigned RND_ROUNDS = 3;
  localparam int unsigned RND_SWEEP_ROUNDS = 12;
  localparam int unsigned RND_STEPS  = 25;
  localparam int unsigned RND_DRAIN  = 20000;  // cycles for a round to end idle
  localparam int unsigned RND_MARGIN = 6;  // either outcome this close to a JOB leaving issue
  localparam int unsigned RND_SPARE  = 8;  // slots kept behind the fetch pointer

  typedef enum int {
    RND_WAITING = 1,  // the failed copy had not started
    RND_STARTED = 2,
    RND_EITHER  = 3,  // its JOB left issue within RND_MARGIN cycles of the error
    RND_DEAD    = 4   // its JOB had already been dropped
  } rnd_class_e;

  typedef struct {
    int          ring;
    int          slot;
    int          index;
    int          job;
    axi_resp_e   resp;
    int unsigned cycle;
    longint      copy;  // push number of the JOB of the failed copy, -1 if the JOB failed
    longint      copy_delivery;  // delivery number of that JOB, -1 if the JOB failed
    longint      order;  // place of the failed copy in fetch order
    rnd_class_e  predicted;
    rnd_class_e  seen;  // RND_WAITING or RND_STARTED once matched to an entry
  } rnd_error_t;

  typedef struct {
    int          job;
    int          ring;
    int unsigned rise;
    int unsigned done;
    int          entry;
  } rnd_abort_t;

  typedef struct {
    err_entry_t  entry;
    int unsigned cycle;
    int          abort_place;
    int          pop_place;
  } rnd_entry_t;

  typedef struct {
    int          ring;
    int          value;
    int unsigned last;
    string       what;
  } rnd_ptr_check_t;

  // Discards after a failed read and after an abort
  typedef struct {
    int  burst;  // place of the failing burst in fetch_log
    int  cmd;  // failing command in that burst
    time cut;  // later bursts requested up to this edge are discarded
  } rnd_cut_t;

  typedef struct {
    int  ring;
    int  job;
    time cut;
  } rnd_skip_t;

  typedef struct {
    int          ring;
    int          index;
    int unsigned number;
  } rnd_delivery_t;

  rnd_cut_t       rnd_cuts     [$];
  rnd_skip_t      rnd_skipped  [$];
  rnd_delivery_t  rnd_expect   [$];  // commands delivered to the fetcher, not yet pushed
  int unsigned    rnd_delivered;
  int unsigned    rnd_job_copy [int];  // delivery number of the latest JOB of each job
  int unsigned    rnd_push_of  [int unsigned];  // push number of each delivery
  int unsigned    rnd_dropped;  // errors on discarded reads
  int             rnd_ptr_model[NUM_RINGS];  // end of the last started job or the last load
  rnd_error_t     rnd_errors   [$];
  rnd_abort_t     rnd_aborts   [$];
  rnd_entry_t     rnd_entries  [$];
  rnd_ptr_check_t rnd_checks   [$];
  int             rnd_running;  // job started last, from its JOB at issue
  bit             rnd_abort_prev;
  int unsigned    rnd_abort_end;
  bit             rnd_drain;
  bit             rnd_toggle   [NUM_RINGS];
  int unsigned    rnd_off_until[NUM_RINGS];
  int unsigned    rnd_low_since[NUM_RINGS];
  bit             rnd_load_wait[NUM_RINGS];
  bit             rnd_failed   [int];  // jobs with a fetch error sent
  int unsigned    rnd_stops;
  int unsigned    rnd_toggles;
  int unsigned    rnd_abort_toggles;  // enables changed while the ring's job aborted
  int unsigned    rnd_loads;
  int unsigned    rnd_skips;
  int unsigned    rnd_cancelled;  // pointer checks cancelled by a load
  int unsigned    rnd_either;
  int unsigned    rnd_dead;
  int unsigned    rnd_twice;
  int unsigned    rnd_logged_abort;  // entries at the end of an abort
  int unsigned    rnd_logged_held;  // entries of jobs not started

  // Latest job of a ring that holds a slot
  function automatic int job_in_slot(int r, int slot);
    for (int j = jobs.size() - 1; j >= 0; j--) begin
      int offset;
      offset = (slot - jobs[j].start % ring_size(r) + ring_size(r)) % ring_size(r);
      if (jobs[j].ring == r && offset < jobs[j].length) return j;
    end
    return -1;
  endfunction

  function automatic int index_in_job(int jn, int slot);
    int r;
    r = jobs[jn].ring;
    return (jobs[jn].start + (slot - jobs[jn].start % ring_size(r) + ring_size(r)) %
            ring_size(r)) % 65536;
  endfunction

  // A move seen by the unit with the beat discards its command too
  task automatic settle_random_beat();
    bit live;
    if (!rnd_beat.valid) return;
    live = rnd_beat.live && !ptr_load_port[rnd_beat.ring] &&
           !(dut.drop_valid && int'(dut.drop_ring) == rnd_beat.ring);
    if (!live && rnd_beat.burst == int'(fetch_delivered) && rnd_beat.cmd == int'(rsp_cmd)) begin
      rsp_live = 0;
    end
    if (rnd_beat.done && rnd_beat.bad) begin
      note_random_error(rnd_beat.ring, rnd_beat.slot, rnd_beat.resp, live, rnd_beat.burst,
                        rnd_beat.cmd);
    end
    if (rnd_beat.done && live && !rnd_beat.bad) note_random_delivery(rnd_beat.ring, rnd_beat.slot);
  endtask

  // The command at the responder reaches the fetcher
  function automatic bit read_live(int r, int slot);
    int k;
    int head_ring;
    int head_slot;
    int jn;
    k = int'(fetch_delivered);
    if (k >= fetch_log.size() || fetch_log[k].moves != ring_moves[r]) return 0;
    if (ptr_load_port[r] || (dut.drop_valid && int'(dut.drop_ring) == r)) return 0;
    if (!slot_any(rsp_req.addr, head_ring, head_slot)) return 0;
    jn = job_in_slot(r, slot);
    if (head_ring != r || jn < 0 || job_in_slot(r, head_slot) != jn) return 0;
    foreach (rnd_cuts[i]) begin
      if (rnd_cuts[i].burst == k && int'(rsp_cmd) > rnd_cuts[i].cmd) return 0;
      if (rnd_cuts[i].burst < k && fetch_log[k].formed <= rnd_cuts[i].cut) return 0;
    end
    foreach (rnd_skipped[i]) begin
      if (rnd_skipped[i].ring == r && rnd_skipped[i].job == jn &&
          fetch_log[k].formed <= rnd_skipped[i].cut) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic void note_random_delivery(int r, int slot);
    int jn;
    int index;
    jn    = job_in_slot(r, slot);
    index = index_in_job(jn, slot);
    rnd_expect.push_back('{ring: r, index: index, number: rnd_delivered});
    if (16'(index) == 16'(jobs[jn].start)) rnd_job_copy[jn] = rnd_delivered;
    rnd_delivered++;
  endfunction

  // Each command pushed by the fetcher against the reads delivered to it
  task automatic note_random_push(int unsigned seq, int r, int index);
    rnd_delivery_t d;
    if (rnd_expect.size() == 0) begin
      fail($sformatf("random fetch errors: ring %0d index %0d pushed, no read delivered", r,
                     index));
      return;
    end
    d = rnd_expect.pop_front();
    if (d.ring != r || 16'(d.index) != 16'(index)) begin
      fail($sformatf("random fetch errors: ring %0d index %0d pushed, %s ring %0d index %0d", r,
                     index, "oldest read delivered", d.ring, d.index));
    end
    rnd_push_of[d.number] = seq;
    foreach (rnd_errors[i]) begin
      if (rnd_errors[i].copy_delivery == longint'(d.number)) rnd_errors[i].copy = seq;
    end
  endtask

  function automatic bit rnd_aborting(int r);
    return rnd_aborts.size() != 0 && rnd_aborts[$].done == 0 && rnd_aborts[$].ring == r;
  endfunction

  // An error on a read that reaches the fetcher discards every burst requested
  // up to the last beat of its command. Its class follows from the JOB of its
  // copy, if that has left issue already.
  task automatic note_random_error(int r, int slot, axi_resp_e resp, bit live, int burst, int cmd);
    rnd_error_t e;
    if (!live) begin
      rnd_dropped++;
      if (rnd_trace) begin
        $display("tb_cmd: cycle %0d: %s on ring %0d slot %0d, read discarded", cycle,
                 resp.name(), r, slot);
      end
      return;
    end
    rnd_cuts.push_back('{burst: burst, cmd: cmd, cut: $time});
    e.ring      = r;
    e.slot      = slot;
    e.resp      = resp;
    e.cycle     = cycle;
    e.job       = job_in_slot(r, slot);
    e.index     = index_in_job(e.job, slot);
    e.copy      = -1;
    e.copy_delivery = -1;
    e.order     = 2 * longint'(rnd_delivered) - 1;
    e.predicted = RND_WAITING;
    e.seen      = rnd_class_e'(0);
    rnd_failed[e.job] = 1;
    if (16'(e.index) != 16'(jobs[e.job].start)) begin
      if (!rnd_job_copy.exists(e.job)) begin
        fail($sformatf("random fetch errors: no JOB delivered for the error at %0d", e.index));
      end else begin
        e.copy_delivery = rnd_job_copy[e.job];
        e.order         = 2 * e.copy_delivery;
        e.copy          = rnd_push_of.exists(e.copy_delivery) ? rnd_push_of[e.copy_delivery] : -2;
        for (int i = job_pops.size() - 1; i >= 0 && e.copy >= 0; i--) begin
          if (longint'(job_pops[i].seq) == e.copy) begin
            if (!pop_started[i]) e.predicted = RND_DEAD;
            else if (cycle - job_pops[i].cycle > RND_MARGIN) e.predicted = RND_STARTED;
            else e.predicted = RND_EITHER;
            break;
          end
        end
      end
    end
    foreach (rnd_errors[i]) begin
      if (rnd_errors[i].ring == r && rnd_errors[i].index == e.index) rnd_twice++;
    end
    rnd_errors.push_back(e);
    if (rnd_trace) begin
      $display("tb_cmd: cycle %0d: %s on ring %0d index %0d of job %0d, class %0d", cycle,
               resp.name(), r, e.index, e.job, e.predicted);
    end
  endtask

  // A JOB leaving issue: a copy whose read failed RND_MARGIN or more cycles
  // before must not start
  task automatic note_random_pop(int unsigned seq, int r, int index);
    if (rnd_trace) begin
      $display("tb_cmd: cycle %0d: JOB of ring %0d at %0d leaves issue, push %0d, %s", cycle, r,
               index, seq, issue_start_job ? "started" : "dropped");
    end
    foreach (rnd_errors[i]) begin
      if (rnd_errors[i].copy == longint'(seq)) begin
        if (cycle - rnd_errors[i].cycle <= RND_MARGIN) rnd_errors[i].predicted = RND_EITHER;
        else if (issue_start_job) begin
          fail($sformatf("random fetch errors: JOB of ring %0d at %0d started %0d cycles %s", r,
                         index, cycle - rnd_errors[i].cycle, "after the read of its copy failed"));
        end
      end
    end
    if (issue_start_job) begin
      rnd_running = job_at(r, index);
      if (rnd_running >= 0) rnd_ptr_model[r] = job_end(rnd_running);
      if (!ring_cfg[r].enable && cycle - rnd_low_since[r] > 2) begin
        fail($sformatf("random fetch errors: job of disabled ring %0d started", r));
      end
    end
  endtask

  // No command of the job issues from now on, and it is not expected to run
  function automatic void give_up(int jn);
    int r;
    r = jobs[jn].ring;
    foreach (jobs[jn].ids[i]) begin
      if (!info[jobs[jn].ids[i]].pushed) info[jobs[jn].ids[i]].stale = 1;
    end
    foreach (plan[r][i]) begin
      if (plan[r][i] == jn) begin
        plan[r].delete(i);
        break;
      end
    end
  endfunction

  // Aborts, entries and pointer checks of one cycle, called by the stale
  // reference after its JOB and entry bookkeeping
  task automatic note_random_cycle();
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ptr_load_port[r]) rnd_ptr_model[r] = int'(ptr_value);
    end

    if (abort && !rnd_abort_prev) begin
      rnd_aborts.push_back('{job: rnd_running, ring: (rnd_running >= 0) ? jobs[rnd_running].ring : -1,
                             rise: cycle, done: 0, entry: -1});
      if (rnd_running >= 0) give_up(rnd_running);
      if (rnd_trace) $display("tb_cmd: cycle %0d: abort of job %0d", cycle, rnd_running);
    end
    rnd_abort_prev = abort;
    if (abort_done && rnd_aborts.size() != 0 && rnd_aborts[$].done == 0) begin
      rnd_aborts[$].done = cycle;
      rnd_abort_end = cycle;
      if (rnd_aborts[$].job >= 0) begin
        rnd_skipped.push_back('{ring: rnd_aborts[$].ring, job: rnd_aborts[$].job, cut: $time});
        rnd_checks.push_back('{ring: rnd_aborts[$].ring, value: job_end(rnd_aborts[$].job),
                               last: cycle + PTR_SLACK, what: "at the end of an abort"});
      end
      if (rnd_trace) $display("tb_cmd: cycle %0d: abort ends", cycle);
    end

    if (err_valid) begin
      rnd_entry_t n;
      n.entry       = err_entry;
      n.cycle       = cycle;
      n.abort_place = -1;
      n.pop_place   = err_jobs[$];
      if (rnd_aborts.size() != 0 && rnd_aborts[$].done != 0 && rnd_aborts[$].entry < 0 &&
          cycle - rnd_aborts[$].done <= LOG_SLACK) begin
        n.abort_place = rnd_aborts.size() - 1;
        rnd_aborts[$].entry = rnd_entries.size();
      end else if (err_entry.cause == ERR_AXI_FETCH && !rnd_aborting(int'(err_entry.ring))) begin
        rnd_checks.push_back('{ring: int'(err_entry.ring), value: rnd_ptr_model[err_entry.ring],
                               last: cycle + PTR_SLACK, what: "at the entry of a dropped job"});
      end
      rnd_entries.push_back(n);
      if (rnd_trace) begin
        $display("tb_cmd: cycle %0d: entry cause %0d ring %0d index %0d%s", cycle,
                 err_entry.cause, err_entry.ring, err_entry.cmd_index,
                 (n.abort_place >= 0) ? ", at an abort end" : "");
      end
    end

    for (int i = rnd_checks.size() - 1; i >= 0; i--) begin
      if (ring_status[rnd_checks[i].ring].fetch_ptr == 16'(rnd_checks[i].value)) begin
        rnd_checks.delete(i);
      end else if (cycle > rnd_checks[i].last) begin
        fail($sformatf("random fetch errors: ring %0d fetch pointer %0d %s, expected %0d",
                       rnd_checks[i].ring, ring_status[rnd_checks[i].ring].fetch_ptr,
                       rnd_checks[i].what, rnd_checks[i].value));
        rnd_checks.delete(i);
      end
    end
  endtask

  // The host of the random test, the one driver of the enables and loads
  // while it runs
  always @(posedge clk) begin
    if (rnd_on) begin
      bit loaded;
      loaded = 0;
      ptr_load <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_cfg[r].enable) begin
          if (ring_status[r].stopped) begin
            ring_cfg[r].enable <= 1'b0;
            rnd_low_since[r] = cycle;
            rnd_off_until[r] = cycle + (rnd_drain ? pick(2 * PTR_SLACK, 40) : pick(2 * PTR_SLACK, 250));
            rnd_stops++;
            rnd_abort_toggles += rnd_aborting(r);
          end else if (rnd_toggle[r] && !rnd_drain) begin
            ring_cfg[r].enable <= 1'b0;
            rnd_low_since[r] = cycle;
            rnd_off_until[r] = cycle + pick(1, 150);
            rnd_toggles++;
            rnd_abort_toggles += rnd_aborting(r);
          end
        end else if (rnd_load_wait[r]) begin
          rnd_load_wait[r] = 0;
          ring_cfg[r].enable <= 1'b1;
        end else if (cycle >= rnd_off_until[r] && cycle - rnd_low_since[r] > 2) begin
          // Loads only while no job of the ring runs or aborts, and clear
          // of the pointer checks at the end of an abort
          if (!loaded && !ring_status[r].running && !rnd_aborting(r) &&
              cycle - rnd_abort_end > 2 * PTR_SLACK && chance(35)) begin
            int value;
            int jn;
            value = int'(ring_status[r].fetch_ptr);
            jn    = job_at(r, value);
            if (jn >= 0 && rnd_failed.exists(jn) && planned(r, jn) && pushed_count(jn) == 0 &&
                chance(40)) begin
              give_up(jn);
              skipped_jobs.push_back(jn);
              value = job_end(jn);
              rnd_skips++;
            end
            for (int i = rnd_checks.size() - 1; i >= 0; i--) begin
              if (rnd_checks[i].ring == r) begin
                rnd_checks.delete(i);
                rnd_cancelled++;
              end
            end
            ptr_value <= RING_PTR_W'(value);
            ptr_load  <= NUM_RINGS'(1 << r);
            rnd_load_wait[r] = 1;
            loaded = 1;
            rnd_loads++;
            if (rnd_trace) $display("tb_cmd: cycle %0d: ring %0d loaded with %0d", cycle, r, value);
          end else begin
            ring_cfg[r].enable <= 1'b1;
            rnd_abort_toggles += rnd_aborting(r);
            if (rnd_trace) $display("tb_cmd: cycle %0d: ring %0d enabled", cycle, r);
          end
        end
        rnd_toggle[r] = 0;
      end
    end
  end

  // Post a job on ring r if it fits, perhaps with a failing read
  task automatic post_failing_job(int r);
    cmd_t body[$];
    int   length;
    int   jn;
    int   used;
    length = pick(1, (r == 0) ? 12 : 7);
    used   = int'(16'(host_tail[r] - ring_status[r].fetch_ptr));
    foreach (plan[r][i]) begin
      if (pushed_count(plan[r][i]) != jobs[plan[r][i]].ids.size()) begin
        if (int'(16'(host_tail[r] - jobs[plan[r][i]].start)) > used) begin
          used = int'(16'(host_tail[r] - jobs[plan[r][i]].start));
        end
        break;
      end
    end
    if (used + length + 1 + int'(RND_SPARE) > ring_size(r)) return;
    random_body(length, body);
    for (int k = 0; k <= length; k++) begin
      err_slot_count[r].delete((host_tail[r] + k) % ring_size(r));
      err_slot_resp[r].delete((host_tail[r] + k) % ring_size(r));
    end
    if (chance(35)) begin
      int slot;
      slot = (host_tail[r] + pick(0, length)) % ring_size(r);
      err_slot_count[r][slot] = chance(25) ? 2 : 1;
      err_slot_resp[r][slot]  = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    end
    post_body(r, body, jn, chance(50));
    plan[r].push_back(jn);
    if (rnd_trace) begin
      $display("tb_cmd: cycle %0d: job %0d on ring %0d at %0d, %0d commands", cycle, jn, r,
               jobs[jn].start, jobs[jn].length);
    end
  endtask

  // Each entry against the errors sent, in the order logged
  task automatic match_random_entries(string name, ref int counts[5]);
    longint last_order;
    last_order = -2;
    expect_errs.delete();
    foreach (rnd_entries[i]) begin
      rnd_entry_t n;
      int         found;
      n     = rnd_entries[i];
      found = -1;
      foreach (rnd_errors[k]) begin
        if (found < 0 && rnd_errors[k].seen == 0 && rnd_errors[k].ring == int'(n.entry.ring) &&
            16'(rnd_errors[k].index) == n.entry.cmd_index) begin
          found = k;
        end
      end
      if (n.entry.cause != ERR_AXI_FETCH || found < 0) begin
        fail($sformatf("%s: entry %p matches no fetch error sent", name, n.entry));
        continue;
      end
      expect_errs.push_back(entry(ERR_AXI_FETCH, rnd_errors[found].ring, rnd_errors[found].index,
                                  slot_addr(rnd_errors[found].ring, rnd_errors[found].index),
                                  rnd_errors[found].resp));
      counts[rnd_errors[found].predicted]++;
      if (n.abort_place >= 0) begin
        rnd_abort_t a;
        a = rnd_aborts[n.abort_place];
        rnd_errors[found].seen = RND_STARTED;
        rnd_logged_abort++;
        if (rnd_errors[found].predicted == RND_WAITING || rnd_errors[found].predicted == RND_DEAD) begin
          fail($sformatf("%s: error at %0d of ring %0d, sent at cycle %0d before its job %s", name,
                         rnd_errors[found].index, rnd_errors[found].ring,
                         rnd_errors[found].cycle, "started, logged at an abort end"));
        end
        if (a.job != rnd_errors[found].job || a.rise < rnd_errors[found].cycle) begin
          fail($sformatf("%s: abort of job %0d from cycle %0d logged the error of job %0d %s %0d",
                         name, a.job, a.rise, rnd_errors[found].job, "sent at cycle",
                         rnd_errors[found].cycle));
        end
      end else begin
        rnd_errors[found].seen = RND_WAITING;
        rnd_logged_held++;
        if (rnd_errors[found].predicted == RND_STARTED) begin
          fail($sformatf("%s: error at %0d of started job %0d, sent at cycle %0d, %s", name,
                         rnd_errors[found].index, rnd_errors[found].job, rnd_errors[found].cycle,
                         "logged without an abort"));
        end
        if (rnd_errors[found].predicted == RND_WAITING && rnd_errors[found].copy >= 0 &&
            (n.pop_place < 0 || longint'(job_pops[n.pop_place].seq) != rnd_errors[found].copy)) begin
          fail($sformatf("%s: error at %0d of job %0d, sent at cycle %0d, %s %0d", name,
                         rnd_errors[found].index, rnd_errors[found].job, rnd_errors[found].cycle,
                         "not logged at the JOB of its copy but at cycle", n.cycle));
        end
        // A failed JOB is logged at once, the held errors in fetch order
        if (rnd_errors[found].copy_delivery < 0 && n.cycle - rnd_errors[found].cycle > LOG_SLACK) begin
          fail($sformatf("%s: error on the JOB at %0d of ring %0d, sent at cycle %0d, %s %0d",
                         name, rnd_errors[found].index, rnd_errors[found].ring,
                         rnd_errors[found].cycle, "logged at cycle", n.cycle));
        end
        if (rnd_errors[found].predicted == RND_WAITING && rnd_errors[found].copy >= 0) begin
          if (rnd_errors[found].order < last_order) begin
            fail($sformatf("%s: error at %0d of ring %0d logged out of fetch order", name,
                           rnd_errors[found].index, rnd_errors[found].ring));
          end
          last_order = rnd_errors[found].order;
        end
      end
    end
    foreach (rnd_errors[k]) begin
      if (rnd_errors[k].seen == 0) begin
        fail($sformatf("%s: %s on ring %0d index %0d of job %0d, sent at cycle %0d, not logged",
                       name, rnd_errors[k].resp.name(), rnd_errors[k].ring, rnd_errors[k].index,
                       rnd_errors[k].job, rnd_errors[k].cycle));
      end
    end
    foreach (rnd_aborts[i]) begin
      if (rnd_aborts[i].entry < 0) begin
        fail($sformatf("%s: abort of job %0d from cycle %0d logged no entry", name,
                       rnd_aborts[i].job, rnd_aborts[i].rise));
      end
    end
  endtask

  // Entries logged so far both at an abort end and without an abort
  function automatic bit rnd_both_kinds();
    bit at_abort;
    bit without;
    foreach (rnd_entries[i]) begin
      if (rnd_entries[i].abort_place >= 0) at_abort = 1;
      else without = 1;
    end
    return at_abort && without;
  endfunction

  task automatic test_ferr_random(int unsigned seed, int unsigned rounds);
    int unsigned rounds_run;
    string       name;
    process      self;
    int          counts[5];
    int unsigned start;
    int unsigned longest;
    bit          done;
    name = "random fetch errors";
    reset_all(6, 5);
    self = process::self();
    self.srandom(seed);
    for (int r = 0; r < NUM_RINGS; r++) begin
      plan[r].delete();
      rnd_toggle[r]    = 0;
      rnd_off_until[r] = 0;
      rnd_low_since[r] = 0;
      rnd_load_wait[r] = 0;
    end
    skipped_jobs.delete();
    rnd_errors.delete();
    rnd_aborts.delete();
    rnd_entries.delete();
    rnd_checks.delete();
    rnd_failed.delete();
    rnd_cuts.delete();
    rnd_skipped.delete();
    rnd_expect.delete();
    rnd_job_copy.delete();
    rnd_push_of.delete();
    rnd_delivered = 0;
    rnd_dropped   = 0;
    for (int r = 0; r < NUM_RINGS; r++) rnd_ptr_model[r] = int'(ring_status[r].fetch_ptr);
    foreach (counts[i]) counts[i] = 0;
    rnd_running       = -1;
    rnd_abort_prev    = 0;
    rnd_abort_end     = 0;
    rnd_drain         = 0;
    rnd_stops         = 0;
    rnd_toggles       = 0;
    rnd_abort_toggles = 0;
    rnd_loads         = 0;
    rnd_skips         = 0;
    rnd_cancelled     = 0;
    rnd_twice         = 0;
    rnd_logged_abort  = 0;
    rnd_logged_held   = 0;
    longest           = 0;
    rnd_on            = 1;

    // Rounds are added, up to four times as many, until an error of a job
    // not started and one of an aborted job have both been logged, because
    // the stream of a seed changes with the build
    rounds_run = 0;
    for (int round = 0;
         round < int'(rounds) ||
         (!rnd_both_kinds() && round < 4 * int'(rounds));
         round++) begin
      rounds_run++;
      for (int e = 0; e < NUM_ENG; e++) hold_until[e] = cycle + pick(0, 100);
      hold_random = 1;
      rnd_drain   = 0;
      for (int n = 0; n < int'(RND_STEPS); n++) begin
        int r;
        r = pick(0, NUM_RINGS - 1);
        if (n < 4 || chance(70)) post_failing_job(r);
        else rnd_toggle[r] = 1;
        repeat (pick(0, 60)) @(posedge clk);
      end
      hold_random = 0;
      for (int e = 0; e < NUM_ENG; e++) stall_engine[e] = 0;

      // Every ring enabled and read to its tail, every planned job done,
      // every error logged and the unit idle
      rnd_drain = 1;
      start = cycle;
      do begin
        @(posedge clk);
        done = !busy && !dut.fetch_busy && !abort && rnd_entries.size() == rnd_errors.size();
        for (int r = 0; r < NUM_RINGS; r++) begin
          done &= ring_cfg[r].enable && !ring_status[r].stopped && !rnd_load_wait[r] &&
                  ring_status[r].fetch_ptr == 16'(host_tail[r]) &&
                  ring_status[r].jobs_done == plan[r].size();
        end
      end while (!done && cycle - start < RND_DRAIN);
      if (cycle - start > longest) longest = cycle - start;
      if (!done) begin
        fail($sformatf("%s: seed %0d round %0d not idle %0d cycles after its last step: %s", name,
                       seed, round, RND_DRAIN,
                       $sformatf("busy %0d, fetcher %0d, %0d of %0d errors logged, %s %0d/%0d %0d/%0d",
                                 busy, dut.fetch_busy, rnd_entries.size(), rnd_errors.size(),
                                 "jobs done", ring_status[0].jobs_done, plan[0].size(),
                                 ring_status[1].jobs_done, plan[1].size())));
        break;
      end
      repeat (30) @(posedge clk);
    end
    rnd_on = 0;
    repeat (2) @(posedge clk);
    if (rnd_expect.size() != 0) begin
      fail($sformatf("%s: %0d commands delivered to the fetcher were never pushed", name,
                     rnd_expect.size()));
    end

    // Errors, aborts and the jobs that ran
    match_random_entries(name, counts);
    expect_job_irqs   = 0;
    expect_fence_irqs = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      int last;
      expect_jobs_done[r] = plan[r].size();
      foreach (plan[r][i]) begin
        check_all_issued(plan[r][i]);
        expect_job_irqs += jobs[plan[r][i]].irq;
      end
      check_ptr(r, host_tail[r], name, "at the end");
      last = -1;
      foreach (job_starts[i]) begin
        if (jobs[job_starts[i]].ring == r) begin
          if (job_starts[i] <= last) begin
            fail($sformatf("%s: job %0d of ring %0d ran after job %0d", name, job_starts[i], r,
                           last));
          end
          last = job_starts[i];
        end
      end
    end
    foreach (skipped_jobs[i]) begin
      if (job_seen(skipped_jobs[i])) begin
        fail($sformatf("%s: job %0d given up by the host reached an engine", name, skipped_jobs[i]));
      end
    end
    check_idle(name);
    check_counts(name);
    $display("tb_cmd: %s: seed %0d, %0d rounds, %0d jobs, %0d run, %0d fetch errors (%0d %s)",
             name, seed, rounds_run, jobs.size(), plan[0].size() + plan[1].size(), rnd_errors.size(),
             rnd_twice, "on a slot that failed before");
    $display("tb_cmd: %s: %0d errors on discarded reads, %0d commands delivered", name,
             rnd_dropped, rnd_delivered);
    $display("tb_cmd: %s: %0d before the start, %0d after it, %0d either, %0d %s, %0d aborts",
             name, counts[RND_WAITING], counts[RND_STARTED], counts[RND_EITHER],
             counts[RND_DEAD], "of dropped copies", rnd_aborts.size());
    $display("tb_cmd: %s: %0d stops, %0d toggles, %0d %s, %0d loads, %0d jobs given up, %0d %s",
             name, rnd_stops, rnd_toggles, rnd_abort_toggles, "enable changes during an abort",
             rnd_loads, rnd_skips, rnd_cancelled, "pointer checks cancelled by a load");
    $display("tb_cmd: %s: longest drain %0d cycles", name, longest);
    if (rnd_logged_held == 0 || rnd_logged_abort == 0) begin
      fail($sformatf("%s: seed %0d logged no error %s", name, seed,
                     (rnd_logged_held == 0) ? "of a job not started" : "at the end of an abort"));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  always @(posedge clk) cycle++;

  task automatic finish_run();
    $display("tb_cmd: stale reference: %0d commands pushed, %0d stale JOBs at issue, %0d %s %0d",
             pushes_total, stale_job_pops, stale_error_logs,
             "of them with a held error, most commands in flight", in_flight_max);
    if (errors == 0) begin
      $display("PASS tb_cmd: %0d cycles, %0d commands issued, %0d fetch requests, %0d fetch errors",
               cycle, issued_total, fetch_requests, fetch_errors_sent);
      $finish;
    end else begin
      $display("FAIL tb_cmd: %0d errors", errors);
      $fatal(1, "tb_cmd failed");
    end
  endtask

  // Tests of the full run, in order. +only=NAME runs one test of any name
  // below, and +moves_only the random ring moves with longer rounds of the
  // two tests after them. Each test task is called at one place alone,
  // because the simulator inlines a task at every call.
  string main_tests[$] = '{
    "sync_counters", "round_robin", "random", "dma_error", "partial_abort", "fetch_error",
    "framing", "host_abort", "bad_command", "hazard_pairs", "multi_release",
    "read_write_region", "abort_held", "malformed_cmd", "bad_job", "fetch_poison",
    "fetch_beat_error", "ptr_load", "ahead_disable", "ahead_two_rings", "ahead_ptr_load",
    "ahead_framing", "ahead_fetch_error", "ahead_mid_fetch", "ahead_same_ptr",
    "ahead_drop_load", "ahead_loads", "ring_moves", "stale_copy", "ferr_moved",
    "error_waits_move", "drop_load", "reset_stale", "random_long", "sync_order",
    "sync_queue_full", "sync_same_cycle", "sync_overflow", "sync_write_signal", "sync_abort",
    "sync_reset", "ferr_random", "ferr_twice", "ferr_move_after", "ferr_other_ring",
    "ferr_reenable", "ferr_reenable_again", "ferr_reenable_first", "ferr_log_meet"
  };

  initial begin
    int unsigned first_cycle;
    int unsigned moves_seed;
    int unsigned ferr_seed;
    int unsigned ferr_rounds;
    int unsigned rounds;
    bit          full_run;
    string       only;
    string       run_list[$];
    errors = 0;
    cycle = 0;
    issued_total = 0;
    next_id = 1;
    fetch_requests = 0;
    fetch_errors_sent = 0;
    host_abort = 1'b0;
    ptr_load = '0;
    ptr_value = '0;
    sync_wr_valid = 1'b0;
    sync_wr_id = '0;
    sync_wr_data = '0;
    sync_in_req = 1'b0;
    sync_in_id = '0;
    sync_out_ack = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) ring_cfg[r] = '0;
    ref_counters_init();
    track_moves = 0;
    hold_random = 0;
    if (!$value$plusargs("moves_seed=%d", moves_seed)) moves_seed = MOVES_SEED;
    if (!$value$plusargs("ferr_seed=%d", ferr_seed)) ferr_seed = RND_SEED;
    rnd_on    = 0;
    rnd_trace = $test$plusargs("ferr_trace");
    ferr_rounds = RND_ROUNDS;

    full_run = 0;
    rounds   = CI_ROUNDS;
    if ($test$plusargs("moves_only")) begin
      run_list = '{"ring_moves", "drop_load", "reset_stale"};
      rounds   = SWEEP_ROUNDS;
    end else if ($test$plusargs("ferr_sweep")) begin
      run_list    = '{"ferr_random"};
      ferr_rounds = RND_SWEEP_ROUNDS;
    end else if ($value$plusargs("only=%s", only)) begin
      run_list = '{only};
    end else begin
      run_list = main_tests;
      full_run = 1;
    end

    foreach (run_list[i]) begin
      string name;
      name = run_list[i];
      first_cycle = cycle;
      case (name)
        "sync_counters":       test_sync_counters();
        "round_robin":         test_round_robin();
        "random", "random_long": test_random((name == "random") ? 12 : 20);
        "dma_error":           test_dma_error();
        "partial_abort":       test_partial_abort();
        "fetch_error":         test_fetch_error();
        "framing":             test_framing();
        "host_abort":          test_host_abort();
        "bad_command":         test_bad_command();
        "hazard_pairs":        test_hazard_pairs();
        "multi_release":       test_multi_release();
        "read_write_region":   test_read_write_region();
        "abort_held":          test_abort_held();
        "malformed_cmd":       test_malformed_cmd();
        "bad_job":             test_bad_job();
        "fetch_poison":        test_fetch_poison();
        "fetch_beat_error":    test_fetch_beat_error();
        "ptr_load":            test_ptr_load();
        "ahead_disable":       test_ahead_disable();
        "ahead_two_rings":     test_ahead_two_rings();
        "ahead_ptr_load":      test_ahead_ptr_load();
        "ahead_framing":       test_ahead_framing();
        "ahead_fetch_error":   test_ahead_fetch_error();
        "ahead_mid_fetch":     test_ahead_mid_fetch();
        "ahead_same_ptr":      test_ahead_same_ptr();
        "ahead_drop_load":     test_ahead_drop_load();
        // One to four loads, then the value read and a load
        "ahead_loads": begin
          for (int k = 0; k < 5; k++) test_ahead_loads((k < 4) ? k + 1 : 2, k == 4);
        end
        "ring_moves":          test_ring_moves(moves_seed, MOVES_STEPS);
        "stale_copy":          test_error_behind_stale_copy();
        "ferr_twice", "ferr_moved": test_two_errors(name == "ferr_moved");
        "error_waits_move":    test_error_waits_move();
        "drop_load":           test_drop_and_load(rounds);
        "reset_stale":         test_reset_stale(rounds);
        "ferr_reenable", "ferr_reenable_again": test_ferr_reenable(name == "ferr_reenable_again");
        "ferr_move_after":     test_ferr_move_after();
        "ferr_other_ring":     test_ferr_other_ring();
        "ferr_reenable_first": test_ferr_reenable_first();
        "sync_order":          test_sync_order();
        "sync_queue_full":     test_sync_queue_full();
        "sync_same_cycle":     test_sync_same_cycle();
        "sync_overflow":       test_sync_overflow();
        "sync_write_signal":   test_sync_write_signal();
        "sync_abort":          test_sync_abort();
        "sync_reset":          test_sync_reset();
        "ferr_random":         test_ferr_random(ferr_seed, ferr_rounds);
        "ferr_log_meet":       test_ferr_log_meet();
        default:               fail($sformatf("no test named %s", name));
      endcase
      $display("tb_cmd: %s done in %0d cycles, %0d errors", name, cycle - first_cycle, errors);
    end

    if (full_run) begin
      $display("tb_cmd: sync: %0d signals out, %0d in, %0d WAITs, %0d SIGNAL waits, %0d collisions",
               sync_out_total, sync_in_total, sync_wait_total, signal_wait_cycles, sync_collisions);
      $display("tb_cmd: sync: %0d host counter writes met a signal", write_collisions);
      $display("tb_cmd: hazard waits RAW %0d WAR %0d WAW %0d, %0d multi-release cycles",
               total_waits(HZ_RAW), total_waits(HZ_WAR), total_waits(HZ_WAW),
               multi_release_cycles);
      $display("tb_cmd: %0d read-and-write commands", self_rw_issued);
      if (stale_job_pops == 0) fail("no stale JOB reached issue");
    end
    finish_run();
  end

  initial begin
    wait (cycle >= WATCHDOG);
    $display("FAIL tb_cmd: watchdog at %0d cycles", cycle);
    $fatal(1, "tb_cmd watchdog");
  end

endmodule
