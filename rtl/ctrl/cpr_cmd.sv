// ============================================================================
// cpr_cmd.sv  Ring fetch, decode, issue and job control
// ============================================================================
module cpr_cmd
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Rings and host control
  input  ring_cfg_t                     i_ring_cfg      [NUM_RINGS],
  output ring_status_t                  o_ring_status   [NUM_RINGS],
  input  logic         [ NUM_RINGS-1:0] i_ring_ptr_load,
  input  logic         [RING_PTR_W-1:0] i_ring_ptr_value,
  input  logic                          i_host_abort,

  // Events to registers
  output logic       [NUM_RINGS-1:0] o_job_done,
  output logic                       o_fence_irq,
  output logic                       o_err_valid,
  output err_entry_t                 o_err_entry,

  // Command fetch
  output fetch_req_t o_fetch_req,
  input  logic       i_fetch_req_ready,
  input  fetch_rsp_t i_fetch_rsp,

  // DMA engine
  output logic       o_dma_issue_valid,
  output dma_issue_t o_dma_issue,
  input  logic       i_dma_issue_ready,
  input  tag_event_t i_dma_release,
  input  tag_event_t i_dma_complete,
  input  axi_err_t   i_dma_err,

  // Matrix cores
  output logic        o_core_issue_valid[NUM_CORES],
  output core_issue_t o_core_issue      [NUM_CORES],
  input  logic        i_core_issue_ready[NUM_CORES],
  input  tag_event_t  i_core_release    [NUM_CORES],
  input  tag_event_t  i_core_complete   [NUM_CORES],

  // Tensor unit
  output logic       o_tmu_issue_valid,
  output tmu_issue_t o_tmu_issue,
  input  logic       i_tmu_issue_ready,
  input  tag_event_t i_tmu_release,
  input  tag_event_t i_tmu_complete,

  // Abort
  output logic o_abort,
  output logic o_abort_done,

  // Sync ports
  output logic                               o_sync_out_req,
  output logic [              SYNC_ID_W-1:0] o_sync_out_id,
  output logic [            SYNC_PEER_W-1:0] o_sync_out_peer,
  input  logic                               i_sync_out_ack,
  input  logic                               i_sync_in_req,
  input  logic [              SYNC_ID_W-1:0] i_sync_in_id,
  output logic                               o_sync_in_ack,
  output logic [NUM_SYNC_IDS*SYNC_CNT_W-1:0] o_sync_count,
  output logic                               o_sync_out_empty,
  input  logic                               i_sync_wr_valid,
  input  logic [              SYNC_ID_W-1:0] i_sync_wr_id,
  input  logic [             SYNC_CNT_W-1:0] i_sync_wr_data,

  // Activity
  output logic o_busy,
  output logic o_stall
);

  localparam int unsigned BUF_DEPTH = 16;
  localparam int unsigned FREE_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned META_W = RING_W + RING_PTR_W + 2;

  // Commands between the fetcher and issue: the buffer and the four
  // decode stages
  localparam int unsigned IN_FLIGHT = BUF_DEPTH + 4;

  // JOB numbers tell apart every JOB in flight and the running job
  localparam int unsigned JOB_NUM_W = $clog2(IN_FLIGHT + 1);

  // ==========================================================================
  // Ring fetch
  // ==========================================================================
  logic       [    FREE_W-1:0] buf_free;
  logic                        push_valid;
  cmd_raw_t                    push_cmd;
  logic       [    RING_W-1:0] push_ring;
  logic       [RING_PTR_W-1:0] push_index;
  logic                        push_first;
  logic                        push_last;
  logic       [ NUM_RINGS-1:0] ring_move;
  logic       [ NUM_RINGS-1:0] ring_stale;
  logic       [ NUM_RINGS-1:0] ring_enable;
  logic       [RING_PTR_W-1:0] fetch_ptr      [NUM_RINGS];
  logic       [ NUM_RINGS-1:0] stopped;
  logic                        ferr_valid;
  logic                        ferr_ready;
  err_entry_t                  ferr_entry;
  logic       [ JOB_NUM_W-1:0] ferr_job;
  logic                        ferr_started;
  logic                        ferr_abort;
  logic                        skip_valid;
  logic       [    RING_W-1:0] skip_ring;
  logic       [RING_PTR_W-1:0] skip_start;
  logic       [RING_PTR_W-1:0] skip_end;
  logic                        start_valid;
  logic       [    RING_W-1:0] start_ring;
  logic       [RING_PTR_W-1:0] start_end;
  logic                        drop_valid;
  logic       [    RING_W-1:0] drop_ring;
  logic                        fetch_busy;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_enable
    assign ring_enable[r] = i_ring_cfg[r].enable;
  end

  cpr_cmd_fetch #(
    .BUF_DEPTH(BUF_DEPTH),
    .JOB_NUM_W(JOB_NUM_W)
  ) u_fetch (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ring_cfg       (i_ring_cfg),
    .i_ring_ptr_load  (i_ring_ptr_load),
    .i_ring_ptr_value (i_ring_ptr_value),
    .o_fetch_ptr      (fetch_ptr),
    .o_stopped        (stopped),
    .o_fetch_req      (o_fetch_req),
    .i_fetch_req_ready(i_fetch_req_ready),
    .i_fetch_rsp      (i_fetch_rsp),
    .i_buf_free       (buf_free),
    .o_push_valid     (push_valid),
    .o_push_cmd       (push_cmd),
    .o_push_ring      (push_ring),
    .o_push_index     (push_index),
    .o_push_first     (push_first),
    .o_push_last      (push_last),
    .o_ring_move      (ring_move),
    .o_err_valid      (ferr_valid),
    .i_err_ready      (ferr_ready),
    .o_err_entry      (ferr_entry),
    .o_err_job        (ferr_job),
    .o_err_started    (ferr_started),
    .i_err_abort      (ferr_abort),
    .i_skip_valid     (skip_valid),
    .i_skip_ring      (skip_ring),
    .i_skip_start     (skip_start),
    .i_skip_end       (skip_end),
    .i_start_valid    (start_valid),
    .i_start_ring     (start_ring),
    .i_start_end      (start_end),
    .i_drop_valid     (drop_valid),
    .i_drop_ring      (drop_ring),
    .o_busy           (fetch_busy)
  );

  // ==========================================================================
  // Command buffer
  // ==========================================================================
  logic                  buf_valid;
  logic                  buf_ready;
  cmd_raw_t              buf_cmd;
  logic     [META_W-1:0] buf_meta;

  cpr_cmd_buf #(
    .DEPTH (BUF_DEPTH),
    .META_W(META_W)
  ) u_buf (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(push_valid),
    .i_push_cmd  (push_cmd),
    .i_push_meta ({push_ring, push_index, push_first, push_last}),
    .o_free      (buf_free),
    .o_valid     (buf_valid),
    .i_ready     (buf_ready),
    .o_cmd       (buf_cmd),
    .o_meta      (buf_meta)
  );

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic                         dec_valid;
  logic                         dec_ready;
  cmd_raw_t                     dec_cmd;
  logic                         dec_first;
  logic        [    META_W-1:0] dec_meta;
  logic                         dec_malformed;
  logic                         dec_unsupported;
  logic        [    RING_W-1:0] dec_ring;
  logic        [RING_PTR_W-1:0] dec_index;
  logic                         dec_last;
  logic                         dec_meta_first;
  region_set_t                  dec_rd_regions;
  region_set_t                  dec_wr_regions;

  cpr_cmd_decode #(
    .META_W(META_W)
  ) u_decode (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (buf_valid),
    .o_ready      (buf_ready),
    .i_cmd        (buf_cmd),
    .i_first      (buf_meta[1]),
    .i_meta       (buf_meta),
    .o_valid      (dec_valid),
    .i_ready      (dec_ready),
    .o_cmd        (dec_cmd),
    .o_first      (dec_first),
    .o_meta       (dec_meta),
    .o_malformed  (dec_malformed),
    .o_unsupported(dec_unsupported),
    .o_rd_regions (dec_rd_regions),
    .o_wr_regions (dec_wr_regions)
  );

  assign {dec_ring, dec_index, dec_meta_first, dec_last} = dec_meta;

  // ==========================================================================
  // Commands fetched before a ring move
  // ==========================================================================
  cpr_cmd_stale #(
    .CAPACITY(IN_FLIGHT)
  ) u_stale (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (push_valid),
    .i_pop  (dec_valid && dec_ready),
    .i_move (ring_move),
    .o_stale(ring_stale)
  );

  // ==========================================================================
  // Issue, scoreboard, tags and jobs
  // ==========================================================================
  logic                       dma_push_valid;
  logic                       dma_push_ready;
  logic                       core_push_valid[NUM_CORES];
  logic                       core_push_ready[NUM_CORES];
  logic                       tmu_push_valid;
  logic                       tmu_push_ready;
  tag_t                       push_tag;
  logic                       flush;
  tag_event_t                 dma_started;
  tag_event_t                 core_started   [NUM_CORES];
  tag_event_t                 tmu_started;
  logic       [   JOBS_W-1:0] jobs_done      [NUM_RINGS];
  logic       [NUM_RINGS-1:0] running;
  logic                       issue_busy;
  logic                       issue_err_valid;
  err_entry_t                 issue_err_entry;
  logic                       signal_valid;
  logic                       signal_ready;
  logic       [SYNC_ID_W-1:0] sync_id;
  logic     [SYNC_PEER_W-1:0] sync_peer;
  logic                       wait_ready;
  logic                       wait_take;

  cpr_cmd_issue #(
    .JOB_NUM_W (JOB_NUM_W),
    .JOB_WINDOW(IN_FLIGHT)
  ) u_issue (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_valid          (dec_valid),
    .o_ready          (dec_ready),
    .i_cmd            (dec_cmd),
    .i_first          (dec_first),
    .i_last           (dec_last),
    .i_ring           (dec_ring),
    .i_index          (dec_index),
    .i_malformed      (dec_malformed),
    .i_unsupported    (dec_unsupported),
    .i_rd_regions     (dec_rd_regions),
    .i_wr_regions     (dec_wr_regions),
    .o_dma_push_valid (dma_push_valid),
    .i_dma_push_ready (dma_push_ready),
    .o_core_push_valid(core_push_valid),
    .i_core_push_ready(core_push_ready),
    .o_tmu_push_valid (tmu_push_valid),
    .i_tmu_push_ready (tmu_push_ready),
    .o_push_tag       (push_tag),
    .o_flush          (flush),
    .i_dma_started    (dma_started),
    .i_core_started   (core_started),
    .i_tmu_started    (tmu_started),
    .i_dma_release    (i_dma_release),
    .i_dma_complete   (i_dma_complete),
    .i_dma_err        (i_dma_err),
    .i_core_release   (i_core_release),
    .i_core_complete  (i_core_complete),
    .i_tmu_release    (i_tmu_release),
    .i_tmu_complete   (i_tmu_complete),
    .o_signal_valid   (signal_valid),
    .i_signal_ready   (signal_ready),
    .o_sync_id        (sync_id),
    .o_sync_peer      (sync_peer),
    .i_wait_ready     (wait_ready),
    .o_wait_take      (wait_take),
    .i_ferr_valid     (ferr_valid),
    .o_ferr_ready     (ferr_ready),
    .i_ferr_entry     (ferr_entry),
    .i_ferr_job       (ferr_job),
    .i_ferr_started   (ferr_started),
    .o_ferr_abort     (ferr_abort),
    .o_skip_valid     (skip_valid),
    .o_skip_ring      (skip_ring),
    .o_skip_start     (skip_start),
    .o_skip_end       (skip_end),
    .i_ring_stale     (ring_stale),
    .i_ring_enable    (ring_enable),
    .o_start_valid    (start_valid),
    .o_start_ring     (start_ring),
    .o_start_end      (start_end),
    .o_drop_valid     (drop_valid),
    .o_drop_ring      (drop_ring),
    .i_host_abort     (i_host_abort),
    .o_abort          (o_abort),
    .o_abort_done     (o_abort_done),
    .o_job_done       (o_job_done),
    .o_fence_irq      (o_fence_irq),
    .o_err_valid      (issue_err_valid),
    .o_err_entry      (issue_err_entry),
    .o_jobs_done      (jobs_done),
    .o_running        (running),
    .o_busy           (issue_busy),
    .o_stall          (o_stall)
  );

  // ==========================================================================
  // Engine queues
  // ==========================================================================
  cpr_cmd_queues u_queues (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_flush           (flush),
    .i_dma_push_valid  (dma_push_valid),
    .o_dma_push_ready  (dma_push_ready),
    .i_core_push_valid (core_push_valid),
    .o_core_push_ready (core_push_ready),
    .i_tmu_push_valid  (tmu_push_valid),
    .o_tmu_push_ready  (tmu_push_ready),
    .i_push_tag        (push_tag),
    .i_push_cmd        (dec_cmd),
    .o_dma_issue_valid (o_dma_issue_valid),
    .o_dma_issue       (o_dma_issue),
    .i_dma_issue_ready (i_dma_issue_ready),
    .o_core_issue_valid(o_core_issue_valid),
    .o_core_issue      (o_core_issue),
    .i_core_issue_ready(i_core_issue_ready),
    .o_tmu_issue_valid (o_tmu_issue_valid),
    .o_tmu_issue       (o_tmu_issue),
    .i_tmu_issue_ready (i_tmu_issue_ready),
    .o_dma_started     (dma_started),
    .o_core_started    (core_started),
    .o_tmu_started     (tmu_started)
  );

  // ==========================================================================
  // Ring status
  // ==========================================================================
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_status
    assign o_ring_status[r].fetch_ptr = fetch_ptr[r];
    assign o_ring_status[r].jobs_done = jobs_done[r];
    assign o_ring_status[r].running   = running[r];
    assign o_ring_status[r].stopped   = stopped[r];
  end

  // ==========================================================================
  // Sync
  // ==========================================================================
  logic       sync_err_valid;
  err_entry_t sync_err_entry;

  cpr_cmd_sync u_sync (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_signal_valid(signal_valid),
    .o_signal_ready(signal_ready),
    .i_signal_id   (sync_id),
    .i_signal_peer (sync_peer),
    .i_wait_id     (sync_id),
    .o_wait_ready  (wait_ready),
    .i_wait_take   (wait_take),
    .o_out_req     (o_sync_out_req),
    .o_out_id      (o_sync_out_id),
    .o_out_peer    (o_sync_out_peer),
    .i_out_ack     (i_sync_out_ack),
    .i_in_req      (i_sync_in_req),
    .i_in_id       (i_sync_in_id),
    .o_in_ack      (o_sync_in_ack),
    .o_err_valid   (sync_err_valid),
    .i_err_ready   (!issue_err_valid),
    .o_err_entry   (sync_err_entry),
    .i_wr_valid    (i_sync_wr_valid),
    .i_wr_id       (i_sync_wr_id),
    .i_wr_data     (i_sync_wr_data),
    .o_count       (o_sync_count),
    .o_out_empty   (o_sync_out_empty)
  );

  // The job's own log entries go first, and an overflow waits a cycle
  assign o_err_valid = issue_err_valid || sync_err_valid;
  assign o_err_entry = issue_err_valid ? issue_err_entry : sync_err_entry;

  // The decoder's copy of the first flag is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic meta_unused;
  assign meta_unused = dec_meta_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_busy = issue_busy || fetch_busy || buf_valid || dec_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Every JOB pushed reaches issue once, so the JOBs counted by the fetcher
  // and not yet by issue are in flight and within the number range
  a_job_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(JOB_NUM_W'(u_fetch.job_count_r - u_issue.head_job_r)) <= IN_FLIGHT);
`endif

endmodule
