// ============================================================================
// cpr_cmd_issue.sv  In-order issue, scoreboard, tags, jobs and abort
// ============================================================================
module cpr_cmd_issue
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
#(
  parameter int unsigned ABORT_BOUND = 8192,
  parameter int unsigned JOB_NUM_W   = 5,
  parameter int unsigned JOB_WINDOW  = 20
) (
  input logic i_clk,
  input logic i_rst_n,

  // Decoded command
  input  logic                      i_valid,
  output logic                      o_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cmd_raw_t                  i_cmd,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                      i_first,
  input  logic                      i_last,
  input  logic     [    RING_W-1:0] i_ring,
  input  logic     [RING_PTR_W-1:0] i_index,
  input  logic                      i_malformed,
  input  logic                      i_unsupported,
  input  region_set_t               i_rd_regions,
  input  region_set_t               i_wr_regions,

  // Engine queues
  output logic       o_dma_push_valid,
  input  logic       i_dma_push_ready,
  output logic       o_core_push_valid[NUM_CORES],
  input  logic       i_core_push_ready[NUM_CORES],
  output logic       o_tmu_push_valid,
  input  logic       i_tmu_push_ready,
  output tag_t       o_push_tag,
  output logic       o_flush,
  input  tag_event_t i_dma_started,
  input  tag_event_t i_core_started   [NUM_CORES],
  input  tag_event_t i_tmu_started,

  // Engine events
  input tag_event_t i_dma_release,
  input tag_event_t i_dma_complete,
  input axi_err_t   i_dma_err,
  input tag_event_t i_core_release [NUM_CORES],
  input tag_event_t i_core_complete[NUM_CORES],
  input tag_event_t i_tmu_release,
  input tag_event_t i_tmu_complete,

  // Sync
  output logic                   o_signal_valid,
  input  logic                   i_signal_ready,
  output logic [  SYNC_ID_W-1:0] o_sync_id,
  output logic [SYNC_PEER_W-1:0] o_sync_peer,
  input  logic                   i_wait_ready,
  output logic                   o_wait_take,

  // Fetcher
  input  logic                        i_ferr_valid,
  output logic                        o_ferr_ready,
  input  err_entry_t                  i_ferr_entry,
  input  logic       [ JOB_NUM_W-1:0] i_ferr_job,
  input  logic                        i_ferr_started,
  output logic                        o_ferr_abort,
  output logic                        o_skip_valid,
  output logic       [    RING_W-1:0] o_skip_ring,
  output logic       [RING_PTR_W-1:0] o_skip_start,
  output logic       [RING_PTR_W-1:0] o_skip_end,
  input  logic       [ NUM_RINGS-1:0] i_ring_stale,
  input  logic       [ NUM_RINGS-1:0] i_ring_enable,
  output logic                        o_start_valid,
  output logic       [    RING_W-1:0] o_start_ring,
  output logic       [RING_PTR_W-1:0] o_start_end,
  output logic                        o_drop_valid,
  output logic       [    RING_W-1:0] o_drop_ring,

  // Host
  input  logic                       i_host_abort,
  output logic                       o_abort,
  output logic                       o_abort_done,
  output logic       [NUM_RINGS-1:0] o_job_done,
  output logic                       o_fence_irq,
  output logic                       o_err_valid,
  output err_entry_t                 o_err_entry,
  output logic       [   JOBS_W-1:0] o_jobs_done [NUM_RINGS],
  output logic       [NUM_RINGS-1:0] o_running,
  output logic                       o_busy,
  output logic                       o_stall
);

  localparam int unsigned NUM_SOURCES = 2 + NUM_CORES;

  typedef logic [RING_PTR_W-1:0] ptr_t;
  typedef logic [JOB_NUM_W-1:0] job_num_t;

  // ==========================================================================
  // Tag table
  // ==========================================================================
  logic [NUM_TAGS-1:0] busy_r;
  logic [NUM_TAGS-1:0] queued_r;
  logic [NUM_TAGS-1:0] released_r;
  ptr_t                tag_index_r[NUM_TAGS];

  logic                tags_idle;
  logic                tag_free;
  tag_t                free_tag;

  assign tags_idle = busy_r == '0;
  assign tag_free  = busy_r != '1;

  always_comb begin
    free_tag = '0;
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      if (!busy_r[t]) begin
        free_tag = tag_t'(t);
      end
    end
  end

  // Events of every engine, decoded per tag
  tag_event_t                release_ev   [NUM_SOURCES];
  tag_event_t                complete_ev  [NUM_SOURCES];
  tag_event_t                started_ev   [NUM_SOURCES];
  logic       [NUM_TAGS-1:0] release_hit;
  logic       [NUM_TAGS-1:0] complete_hit;
  logic       [NUM_TAGS-1:0] started_hit;
  logic       [NUM_TAGS-1:0] flush_hit;

  assign release_ev[0]  = i_dma_release;
  assign complete_ev[0] = i_dma_complete;
  assign started_ev[0]  = i_dma_started;
  assign release_ev[1]  = i_tmu_release;
  assign complete_ev[1] = i_tmu_complete;
  assign started_ev[1]  = i_tmu_started;
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_ev
    assign release_ev[2+c]  = i_core_release[c];
    assign complete_ev[2+c] = i_core_complete[c];
    assign started_ev[2+c]  = i_core_started[c];
  end

  always_comb begin
    release_hit  = '0;
    complete_hit = '0;
    started_hit  = '0;
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (release_ev[e].valid) begin
        release_hit[release_ev[e].tag] = 1'b1;
      end
      if (complete_ev[e].valid) begin
        complete_hit[complete_ev[e].tag] = 1'b1;
      end
      if (started_ev[e].valid) begin
        started_hit[started_ev[e].tag] = 1'b1;
      end
    end
  end

  // Queued commands leave in the abort flush, started ones release normally
  assign flush_hit = o_flush ? (queued_r & ~started_hit) : '0;

  // ==========================================================================
  // Job state
  // ==========================================================================
  logic                    job_active_r;
  logic                    job_started_r;
  logic                    job_ending_r;
  logic                    job_irq_r;
  logic       [RING_W-1:0] job_ring_r;
  ptr_t                    job_start_r;
  ptr_t                    job_end_r;
  ptr_t                    next_index_r;
  logic                    abort_r;
  logic                    discard_r;
  err_entry_t              abort_entry_r;
  job_num_t                run_job_r;
  job_num_t                head_job_r;
  logic                    poison_r;
  job_num_t                poison_job_r;
  err_entry_t              poison_entry_r;
  logic       [JOBS_W-1:0] jobs_done_r    [NUM_RINGS];

  logic                    ferr_current;
  logic                    ferr_owned;
  logic                    ferr_direct;
  logic                    ferr_poison;
  logic                    abort_event;
  logic                    abort_start;
  err_entry_t              abort_entry;
  logic                    abort_done;
  logic                    job_end;

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  opcode_e                 opcode;
  logic                    to_dma;
  logic                    to_core;
  logic                    to_tmu;
  logic       [CORE_W-1:0] core_sel;
  logic                    engine_ready;
  logic                    consume;
  logic                    start_job;
  logic                    stale_job;
  logic                    drop_job;
  logic                    push;
  logic                    fence_pass;
  logic                    is_signal;
  logic                    is_wait;
  logic                    signal_push;
  logic                    wait_take;
  logic                    hazard;
  logic                    poison_hit;
  logic                    poison_log;
  logic                    decode_abort;
  ptr_t                    job_length;

  assign opcode     = opcode_e'(i_cmd[7:0]);
  assign to_dma     = opcode == OP_DMA;
  assign to_core    = (opcode == OP_TMATMUL) || (opcode == OP_POST) || (opcode == OP_REDUCE);
  assign to_tmu     = opcode == OP_TMU;
  assign core_sel   = CORE_W'(i_cmd[8]);
  assign is_signal  = (opcode == OP_SYNC) && !i_cmd[8];
  assign is_wait    = (opcode == OP_SYNC) && i_cmd[8];
  assign job_length = (i_cmd[47:32] == '0) ? ptr_t'(1) : ptr_t'(i_cmd[47:32]);

  // A JOB fetched before its ring was last moved, by a drop or a host
  // write of its base, size or fetch pointer, is stale. Neither a stale JOB
  // nor one of a disabled ring starts.
  assign stale_job  = i_ring_stale[i_ring];

  // A held fetch error belongs to the JOB of its number, stale or not
  assign poison_hit = poison_r && (poison_job_r == head_job_r);

  always_comb begin
    engine_ready = 1'b0;
    if (to_dma) begin
      engine_ready = i_dma_push_ready;
    end else if (to_tmu) begin
      engine_ready = i_tmu_push_ready;
    end else if (to_core) begin
      // A core bit past the last core selects none, and the decoder rejects it
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_sel == CORE_W'(c)) begin
          engine_ready = i_core_push_ready[c];
        end
      end
    end
  end

  always_comb begin
    consume      = 1'b0;
    start_job    = 1'b0;
    drop_job     = 1'b0;
    push         = 1'b0;
    fence_pass   = 1'b0;
    signal_push  = 1'b0;
    wait_take    = 1'b0;
    poison_log   = 1'b0;
    decode_abort = 1'b0;
    if (i_valid) begin
      if (i_first) begin
        // A job starts only after the previous one has ended
        if (!job_active_r && !ferr_owned) begin
          consume = 1'b1;
          if (poison_hit) begin
            poison_log = 1'b1;
          end else if (stale_job || !i_ring_enable[i_ring]) begin
            drop_job = 1'b1;
          end else begin
            start_job    = 1'b1;
            decode_abort = i_malformed || i_unsupported;
          end
        end
      end else if (discard_r || abort_r) begin
        consume = 1'b1;
      end else if (i_malformed || i_unsupported) begin
        consume      = 1'b1;
        decode_abort = 1'b1;
      end else if (opcode == OP_FENCE) begin
        consume    = tags_idle;
        fence_pass = tags_idle;
      end else if (is_signal) begin
        // Like FENCE, after every earlier command of the job has completed
        signal_push = tags_idle && i_signal_ready && !abort_event;
        consume     = signal_push;
      end else if (is_wait) begin
        wait_take = i_wait_ready && !abort_event;
        consume   = wait_take;
      end else begin
        consume = tag_free && engine_ready && !hazard && !abort_event;
        push    = consume;
      end
    end
  end

  assign o_ready          = consume;
  assign o_push_tag       = free_tag;
  assign o_dma_push_valid = push && to_dma;
  assign o_tmu_push_valid = push && to_tmu;
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_push
    assign o_core_push_valid[c] = push && to_core && (core_sel == CORE_W'(c));
  end

  // ==========================================================================
  // Region scoreboard
  // ==========================================================================
  logic [NUM_TAGS-1:0] sb_held;
  logic                sb_empty;

  cpr_cmd_sb u_sb (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rd_regions(i_rd_regions),
    .i_wr_regions(i_wr_regions),
    .o_hazard    (hazard),
    .i_alloc     (push),
    .i_alloc_tag (free_tag),
    .i_clear     (release_hit | flush_hit),
    .o_held      (sb_held),
    .o_empty     (sb_empty)
  );

  // ==========================================================================
  // Abort
  // ==========================================================================

  // A fetch error of the running job aborts it. One of a job that has not
  // started is held until its JOB arrives, so that its commands are dropped.
  // Errors come in the order of their JOBs, each of which reaches issue, so
  // a held error is older than a waiting one and its JOB comes first. The
  // JOB of a waiting error is held back until the error has been taken. The
  // error of a JOB whose own read failed is logged at once, but waits a cycle
  // while an abort end or a held error writes the log port.
  assign ferr_current = i_ferr_valid && i_ferr_started && job_active_r &&
                        (i_ferr_job == run_job_r);
  assign ferr_owned   = i_ferr_valid && i_ferr_started && (i_ferr_job == head_job_r);
  assign ferr_direct  = i_ferr_valid && !i_ferr_started && !abort_done && !poison_log;
  assign ferr_poison  = i_ferr_valid && i_ferr_started && !ferr_current && !poison_r;
  assign o_ferr_ready = ferr_current || ferr_direct || ferr_poison;
  assign o_ferr_abort = ferr_current;

  // The drain does not finish in the cycle that an error of the same job
  // is taken, so that no error of an ended job is left to poison a later one
  assign abort_done = abort_r && tags_idle && !ferr_current;

  // Issue stops in the cycle of an abort, and queued commands leave in the next
  assign abort_event = job_active_r && !abort_r && (i_dma_err.valid || ferr_current || i_host_abort);
  assign job_end = job_active_r && job_ending_r && !abort_r && tags_idle && !abort_start;

  always_comb begin
    abort_start = 1'b0;
    abort_entry = '0;
    abort_entry.ring = job_ring_r;
    if (start_job && decode_abort) begin
      abort_start           = 1'b1;
      abort_entry.cause     = i_malformed ? ERR_MALFORMED : ERR_UNSUPPORTED;
      abort_entry.ring      = i_ring;
      abort_entry.cmd_index = i_index;
    end else if (job_active_r && !abort_r) begin
      if (i_dma_err.valid) begin
        abort_start           = 1'b1;
        abort_entry.cause     = ERR_AXI_DATA;
        abort_entry.cmd_index = tag_index_r[i_dma_err.tag];
        abort_entry.id        = i_dma_err.id;
        abort_entry.addr      = i_dma_err.addr;
        abort_entry.resp      = i_dma_err.resp;
      end else if (ferr_current) begin
        abort_start = 1'b1;
        abort_entry = i_ferr_entry;
      end else if (decode_abort) begin
        abort_start           = 1'b1;
        abort_entry.cause     = i_malformed ? ERR_MALFORMED : ERR_UNSUPPORTED;
        abort_entry.cmd_index = i_index;
      end else if (i_host_abort) begin
        abort_start           = 1'b1;
        abort_entry.cause     = ERR_HOST_ABORT;
        abort_entry.cmd_index = next_index_r;
      end
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= '0;
      queued_r       <= '0;
      released_r     <= '0;
      job_active_r   <= 1'b0;
      job_started_r  <= 1'b0;
      job_ending_r   <= 1'b0;
      job_irq_r      <= 1'b0;
      job_ring_r     <= '0;
      job_start_r    <= '0;
      job_end_r      <= '0;
      next_index_r   <= '0;
      abort_r        <= 1'b0;
      discard_r      <= 1'b0;
      abort_entry_r  <= '0;
      head_job_r     <= '0;
      poison_r       <= 1'b0;
      poison_entry_r <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        jobs_done_r[r] <= '0;
      end
    end else begin
      // Tags
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (started_hit[t]) begin
          queued_r[t] <= 1'b0;
        end
        if (release_hit[t]) begin
          released_r[t] <= 1'b1;
        end
        if (complete_hit[t] || flush_hit[t]) begin
          busy_r[t]     <= 1'b0;
          queued_r[t]   <= 1'b0;
          released_r[t] <= 1'b0;
        end
      end
      if (push) begin
        busy_r[free_tag]      <= 1'b1;
        queued_r[free_tag]    <= 1'b1;
        released_r[free_tag]  <= 1'b0;
        tag_index_r[free_tag] <= i_index;
      end

      // Job start, progress and end
      if (consume && !i_first) begin
        next_index_r <= i_index + ptr_t'(1);
        if (i_last && !discard_r && !abort_r) begin
          job_ending_r <= 1'b1;
        end
      end
      job_started_r <= start_job;
      if (consume && i_first) begin
        head_job_r <= head_job_r + job_num_t'(1);
      end
      if (start_job) begin
        run_job_r    <= head_job_r;
        job_active_r <= 1'b1;
        job_ending_r <= i_last;
        job_irq_r    <= i_cmd[8];
        job_ring_r   <= i_ring;
        job_start_r  <= i_index;
        job_end_r    <= i_index + job_length;
        next_index_r <= i_index + ptr_t'(1);
        discard_r    <= 1'b0;
      end
      if (job_end) begin
        job_active_r <= 1'b0;
        job_ending_r <= 1'b0;
        jobs_done_r[job_ring_r] <= jobs_done_r[job_ring_r] + JOBS_W'(1);
      end

      // Abort drain
      if (abort_start) begin
        abort_r       <= 1'b1;
        discard_r     <= 1'b1;
        abort_entry_r <= abort_entry;
      end
      if (abort_done) begin
        abort_r      <= 1'b0;
        job_active_r <= 1'b0;
        job_ending_r <= 1'b0;
      end

      // Body of a job that does not start
      if (drop_job) begin
        discard_r <= 1'b1;
      end

      // Fetch error of a job that has not started
      if (i_valid && i_first && poison_log) begin
        poison_r  <= 1'b0;
        discard_r <= 1'b1;
      end
      if (ferr_poison) begin
        poison_r       <= 1'b1;
        poison_job_r   <= i_ferr_job;
        poison_entry_r <= i_ferr_entry;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_flush      = abort_r;
  assign o_abort      = abort_r;
  assign o_abort_done = abort_done;
  assign o_skip_valid = abort_done;
  assign o_skip_ring  = job_ring_r;
  assign o_skip_start = job_start_r;
  assign o_skip_end   = job_end_r;
  assign o_fence_irq  = fence_pass && i_cmd[8];

  // Job starts and drops to the fetcher. A stale JOB needs no rewind, because
  // the move that made it stale has already set its ring's pointer.
  assign o_start_valid = job_started_r;
  assign o_start_ring  = job_ring_r;
  assign o_start_end   = job_end_r;
  assign o_drop_valid  = drop_job && !stale_job;
  assign o_drop_ring   = i_ring;

  assign o_signal_valid = signal_push;
  assign o_wait_take    = wait_take;
  assign o_sync_id      = i_cmd[32+:SYNC_ID_W];
  assign o_sync_peer    = i_cmd[40+:SYNC_PEER_W];

  always_comb begin
    o_err_valid = 1'b1;
    o_err_entry = abort_entry_r;
    if (poison_log) begin
      o_err_entry = poison_entry_r;
    end else if (ferr_direct) begin
      o_err_entry = i_ferr_entry;
    end else if (!abort_done) begin
      o_err_valid = 1'b0;
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assign o_job_done[r]  = job_end && job_irq_r && (job_ring_r == RING_W'(r));
    assign o_jobs_done[r] = jobs_done_r[r];
    assign o_running[r]   = job_active_r && (job_ring_r == RING_W'(r));
  end

  assign o_busy  = job_active_r || !tags_idle;
  assign o_stall = i_valid && !consume;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar e = 0; e < NUM_SOURCES; e++) begin : g_ev_sva
    a_release_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_ev[e].valid |-> busy_r[release_ev[e].tag] && !queued_r[release_ev[e].tag] &&
                              !released_r[release_ev[e].tag]);

    a_complete_after_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete_ev[e].valid |-> busy_r[complete_ev[e].tag] && !queued_r[complete_ev[e].tag] &&
                               (released_r[complete_ev[e].tag] || release_hit[complete_ev[e].tag]));

    a_started_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_ev[e].valid |-> busy_r[started_ev[e].tag] && queued_r[started_ev[e].tag]);

    for (genvar f = e + 1; f < NUM_SOURCES; f++) begin : g_pair
      a_release_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_ev[e].valid && release_ev[f].valid |-> release_ev[e].tag != release_ev[f].tag);

      a_complete_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        complete_ev[e].valid && complete_ev[f].valid |->
        complete_ev[e].tag != complete_ev[f].tag);
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !busy_r[free_tag]);

  a_dma_err_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_err.valid |-> busy_r[i_dma_err.tag] && job_active_r);

  a_job_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_end |-> tags_idle && !abort_r);

  a_no_push_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !abort_r && job_active_r);

  a_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_first |-> job_active_r || discard_r);

  a_sync_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    signal_push || wait_take |-> job_active_r && !abort_r && !discard_r && !i_first);

  a_signal_after_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) signal_push |-> tags_idle);

  // JOB numbers in use lie within the JOBs between the fetcher and issue,
  // plus the running job just behind them. A held error belongs to a JOB not
  // yet at issue, a waiting one to the running job or to a later JOB than
  // the held error's.
  a_running_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_active_r |-> run_job_r == head_job_r - job_num_t'(1));

  a_poison_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    poison_r |-> int'(job_num_t'(poison_job_r - head_job_r)) < JOB_WINDOW);

  a_ferr_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ferr_valid && i_ferr_started && !ferr_current |->
    int'(job_num_t'(i_ferr_job - head_job_r)) < JOB_WINDOW &&
    (!poison_r || int'(job_num_t'(i_ferr_job - head_job_r)) >
                  int'(job_num_t'(poison_job_r - head_job_r))));

  // The JOB of a held error logs it, and the next error is taken after
  a_poison_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_first && poison_hit |-> consume || job_active_r);

  a_drop_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_job |-> !start_job && !job_active_r && !push);

  a_one_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    {poison_log, ferr_direct, abort_done}
  ));

  a_abort_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
    abort_r
  ) |-> ##[1:ABORT_BOUND] !abort_r);

  a_queued_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (queued_r & ~busy_r) == '0 && (released_r & ~busy_r) == '0);

  // Regions are held from issue to release only
  a_held_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sb_held & ~busy_r) == '0 && (sb_held & released_r) == '0);

  a_abort_leaves_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_done |-> sb_empty);

  a_job_end_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_end |-> sb_empty);

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tags_idle |-> sb_empty);

endmodule
