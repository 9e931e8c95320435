// ============================================================================
// cpr_cmd_fetch.sv  Ring fetcher with job framing
// ============================================================================
module cpr_cmd_fetch
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
#(
  parameter int unsigned BUF_DEPTH = 16,
  parameter int unsigned JOB_NUM_W = 5,
  localparam int unsigned FREE_W = $clog2(BUF_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Rings
  input  ring_cfg_t                  i_ring_cfg      [NUM_RINGS],
  input  logic      [ NUM_RINGS-1:0] i_ring_ptr_load,
  input  logic      [RING_PTR_W-1:0] i_ring_ptr_value,
  output logic      [RING_PTR_W-1:0] o_fetch_ptr     [NUM_RINGS],
  output logic      [ NUM_RINGS-1:0] o_stopped,

  // Fetch reads
  output fetch_req_t o_fetch_req,
  input  logic       i_fetch_req_ready,
  input  fetch_rsp_t i_fetch_rsp,

  // Command buffer
  input  logic     [    FREE_W-1:0] i_buf_free,
  output logic                      o_push_valid,
  output cmd_raw_t                  o_push_cmd,
  output logic     [    RING_W-1:0] o_push_ring,
  output logic     [RING_PTR_W-1:0] o_push_index,
  output logic                      o_push_first,
  output logic                      o_push_last,
  output logic      [ NUM_RINGS-1:0] o_ring_move,

  // Fetch and framing errors
  output logic                        o_err_valid,
  input  logic                        i_err_ready,
  output err_entry_t                  o_err_entry,
  output logic       [ JOB_NUM_W-1:0] o_err_job,
  output logic                        o_err_started,
  input  logic                        i_err_abort,

  // Skip after an abort
  input logic                  i_skip_valid,
  input logic [    RING_W-1:0] i_skip_ring,
  input logic [RING_PTR_W-1:0] i_skip_start,
  input logic [RING_PTR_W-1:0] i_skip_end,

  // Job starts and dropped jobs at issue
  input logic                  i_start_valid,
  input logic [    RING_W-1:0] i_start_ring,
  input logic [RING_PTR_W-1:0] i_start_end,
  input logic                  i_drop_valid,
  input logic [    RING_W-1:0] i_drop_ring,

  output logic o_busy
);

  localparam int unsigned BEATS = CMD_W / WORD_W;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_W = $clog2(DESC_DEPTH);
  localparam int unsigned BURST_W = 4;
  localparam int unsigned SLOT_SH = $clog2(CMD_BYTES);
  localparam int unsigned PAGE_CMDS = PAGE_BYTES / CMD_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_CMDS);

  typedef logic [RING_PTR_W-1:0] ptr_t;
  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [DESC_W-1:0] desc_ptr_t;

  typedef struct packed {
    logic [RING_W-1:0]     ring;
    ptr_t                  start;
    ptr_t                  index;
    logic [AXI_ADDR_W-1:0] addr;
    logic                  head;
    logic                  drop;
  } desc_t;

  typedef enum logic [1:0] {
    ST_SELECT = 2'd0,
    ST_HEAD   = 2'd1,
    ST_BODY   = 2'd2
  } state_e;

  // Signed compare of free-running pointers: a is ahead of b
  function automatic logic ahead(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = a - b;
    return !diff[RING_PTR_W-1] && (diff != '0);
  endfunction

  function automatic burst_t clamp(logic [RING_PTR_W:0] value);
    return (value > (RING_PTR_W + 1)'(FETCH_MAX_CMDS)) ? burst_t'(FETCH_MAX_CMDS) : burst_t'(value);
  endfunction

  function automatic burst_t min_burst(burst_t a, burst_t b);
    return (a < b) ? a : b;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  ptr_t                              ptr_r          [ NUM_RINGS];
  ptr_t                              received_r     [ NUM_RINGS];
  ptr_t                              started_end_r  [ NUM_RINGS];
  logic       [       NUM_RINGS-1:0] stopped_r;
  state_e                            state_r;
  logic       [          RING_W-1:0] cur_ring_r;
  ptr_t                              cur_start_r;
  ptr_t                              cur_end_r;
  logic       [          RING_W-1:0] last_ring_r;
  fetch_req_t                        req_r;
  logic       [          FREE_W-1:0] outstanding_r;

  desc_t                             desc_r         [DESC_DEPTH];
  desc_ptr_t                         desc_wr_r;
  desc_ptr_t                         desc_rd_r;
  logic       [            DESC_W:0] desc_count_r;

  logic       [          BEAT_W-1:0] beat_r;
  burst_t                            cmd_in_burst_r;
  logic                              beat_err_r;
  axi_resp_e                         beat_resp_r;
  logic       [(BEATS-1)*WORD_W-1:0] asm_r;
  ptr_t                              rx_end_r;
  ptr_t                              rx_index_r;

  logic                              hdr_valid_r;
  ptr_t                              hdr_end_r;
  ptr_t                              job_len_r;
  logic                              past_end_r;

  // The entry of a fetch error has a slot-aligned address and one of two
  // causes. Those constant bits are formed at the output, because flops
  // without reset that only load constants power up to any value.
  logic                              err_valid_r;
  logic                              err_axi_r;
  logic       [          RING_W-1:0] err_ring_r;
  ptr_t                              err_index_r;
  logic       [        AXI_ID_W-1:0] err_id_r;
  logic       [AXI_ADDR_W-1:SLOT_SH] err_addr_r;
  axi_resp_e                         err_resp_r;
  logic       [       JOB_NUM_W-1:0] err_job_r;
  logic                              err_started_r;

  // JOBs pushed, and rings held from a fetch error that aborts their running
  // job until the skip at the end of that abort
  logic       [       JOB_NUM_W-1:0] job_count_r;
  logic       [       NUM_RINGS-1:0] held_r;

  // ==========================================================================
  // Burst sizing per ring
  // ==========================================================================
  logic       [       NUM_RINGS-1:0] has_work;
  burst_t                            ring_burst     [ NUM_RINGS];
  logic       [      AXI_ADDR_W-1:0] ring_addr      [ NUM_RINGS];
  burst_t                            ring_burst_r   [ NUM_RINGS];
  logic       [      AXI_ADDR_W-1:0] ring_addr_r    [ NUM_RINGS];
  logic                              burst_fresh_r;
  logic       [          FREE_W-1:0] credit;

  assign credit = i_buf_free - outstanding_r;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      ptr_t                  mask;
      ptr_t                  slot;
      ptr_t                  to_end_m1;
      burst_t                to_end;
      logic   [    PAGE_W:0] to_page;
      logic   [RING_PTR_W:0] limit;

      mask = ptr_t'((17'd1 << i_ring_cfg[r].size_log2) - 17'd1);
      slot = ptr_r[r] & mask;

      // Slots to the ring end less one is mask - slot, which needs no borrow
      to_end_m1 = mask & ~ptr_r[r];
      if (to_end_m1 >= ptr_t'(FETCH_MAX_CMDS)) begin
        to_end = burst_t'(FETCH_MAX_CMDS);
      end else begin
        to_end = burst_t'(to_end_m1) + burst_t'(1);
      end

      ring_addr[r] = i_ring_cfg[r].base + (AXI_ADDR_W'(slot) << SLOT_SH);
      to_page = (PAGE_W + 1)'(PAGE_CMDS) - (PAGE_W + 1)'(ring_addr[r][SLOT_SH+:PAGE_W]);
      has_work[r] = ahead(i_ring_cfg[r].tail, ptr_r[r]);
      limit = (RING_PTR_W + 1)'(i_ring_cfg[r].tail - ptr_r[r]);
      if ((state_r == ST_BODY) && (RING_W'(r) == cur_ring_r)) begin
        limit = (RING_PTR_W + 1)'(cur_end_r - ptr_r[r]);
        if (!has_work[r]) begin
          limit = '0;
        end else if (ahead(cur_end_r, i_ring_cfg[r].tail)) begin
          limit = (RING_PTR_W + 1)'(i_ring_cfg[r].tail - ptr_r[r]);
        end
      end else if (!has_work[r]) begin
        limit = '0;
      end

      // Pairwise minimum
      ring_burst[r] = min_burst(min_burst(clamp(limit), to_end),
                                min_burst(clamp((RING_PTR_W + 1)'(to_page)),
                                          clamp((RING_PTR_W + 1)'(credit))));
    end
  end

  // The burst sizes are used one cycle after they are computed. A request
  // waits for req_r to empty, and the credit only grows without a request,
  // so a stale size is never too large. The events that move a pointer or
  // the job end otherwise hold requests off for one cycle.
  always_ff @(posedge i_clk) begin
    ring_burst_r <= ring_burst;
    ring_addr_r  <= ring_addr;
  end

  // ==========================================================================
  // Request decision
  // ==========================================================================
  logic              flush;
  logic              hdr_valid;
  logic              hdr_seen;
  ptr_t              hdr_end;
  logic              can_request;
  logic              select_valid;
  logic [RING_W-1:0] select_ring;
  logic              issue_req;
  logic [RING_W-1:0] req_ring;
  logic              skip_cur;

  // A job dropped at issue, or a host write of a ring's position, takes every
  // fetch of the ring not yet pushed with it. No job of such a ring runs. A
  // request of that ring in the same cycle is dropped by its descriptor and
  // its pointer move is undone, so the move does not gate the request.
  logic [NUM_RINGS-1:0] ring_move;
  logic                 drop_cur;

  always_comb begin
    ring_move = i_ring_ptr_load;
    if (i_drop_valid) begin
      ring_move[i_drop_ring] = 1'b1;
    end
  end

  assign drop_cur = ring_move[cur_ring_r] && (state_r != ST_SELECT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_fresh_r <= 1'b0;
    end else begin
      burst_fresh_r <= !(hdr_valid_r || flush || i_skip_valid || (ring_move != '0));
    end
  end

  assign can_request = !req_r.valid && burst_fresh_r &&
                       (desc_count_r < (DESC_W + 1)'(DESC_DEPTH)) && !err_valid_r && !flush;

  assign skip_cur = i_skip_valid && (state_r != ST_SELECT) && (i_skip_ring == cur_ring_r) &&
                    (i_skip_start == cur_start_r);

  // Round robin from the ring after the last one served: the lowest ready
  // ring above last_ring_r, else the lowest ready ring
  logic [NUM_RINGS-1:0] ring_ready;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_ready[r] = (ring_burst_r[r] != '0) && i_ring_cfg[r].enable && !stopped_r[r] &&
                      !held_r[r];
    end
  end

  always_comb begin
    select_valid = 1'b0;
    select_ring  = '0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (ring_ready[r] && (RING_W'(r) <= last_ring_r)) begin
        select_valid = 1'b1;
        select_ring  = RING_W'(r);
      end
    end
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (ring_ready[r] && (RING_W'(r) > last_ring_r)) begin
        select_valid = 1'b1;
        select_ring  = RING_W'(r);
      end
    end
  end

  // The ring of a request does not wait for the request decision, so that
  // the pointer add below starts from flops and a flush or skip only gates
  // its write.
  assign req_ring = (state_r == ST_SELECT) ? select_ring : cur_ring_r;

  always_comb begin
    issue_req = 1'b0;
    if (can_request && !skip_cur) begin
      if (state_r == ST_SELECT && select_valid) begin
        issue_req = 1'b1;
      end else if (state_r == ST_BODY && cur_end_r != ptr_r[cur_ring_r]) begin
        issue_req = ring_burst_r[cur_ring_r] != '0;
      end
    end
  end

  // Descriptor of the request being formed. One that belongs to a job
  // skipped in the same cycle is dropped at once. Only queued descriptors
  // are matched against a skip, because a free slot still holds an old
  // descriptor that may belong to the skipped job.
  desc_t                 req_desc;
  ptr_t                  req_start;
  logic [DESC_DEPTH-1:0] desc_queued;

  assign req_start = (state_r == ST_SELECT) ? ptr_r[req_ring] : cur_start_r;

  always_comb begin
    req_desc = '{
      ring: req_ring,
      start: req_start,
      index: ptr_r[req_ring],
      addr: ring_addr_r[req_ring],
      head: state_r == ST_SELECT,
      drop: (i_skip_valid && (i_skip_ring == req_ring) && (i_skip_start == req_start)) ||
            ring_move[req_ring]
    };
    for (int d = 0; d < DESC_DEPTH; d++) begin
      desc_queued[d] = (DESC_W + 1)'(desc_ptr_t'(DESC_W'(d) - desc_rd_r)) < desc_count_r;
    end
  end

  // Pointer moves per ring
  ptr_t                 ptr_burst_end  [NUM_RINGS];
  logic [NUM_RINGS-1:0] skip_moves_ptr;
  logic [NUM_RINGS-1:0] skip_moves_rcv;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      ptr_burst_end[r]  = ptr_r[r] + ptr_t'(ring_burst_r[r]);
      skip_moves_ptr[r] = (i_skip_ring == RING_W'(r)) && ahead(i_skip_end, ptr_r[r]);
      skip_moves_rcv[r] = (i_skip_ring == RING_W'(r)) && ahead(i_skip_end, received_r[r]);
    end
  end

  // ==========================================================================
  // Receive
  // ==========================================================================
  desc_t                            rx_desc;
  logic                             rx_beat;
  logic                             rx_cmd_done;
  logic                             rx_bad_beat;
  logic                             rx_err;
  axi_resp_e                        rx_resp;
  ptr_t                             rx_index;
  cmd_raw_t                         rx_cmd;
  logic                             rx_drop;
  logic                             rx_is_head;
  logic                             rx_framing;
  ptr_t                             rx_length;
  logic      [AXI_ADDR_W-1:SLOT_SH] rx_slot;

  assign rx_desc = desc_r[desc_rd_r];
  assign rx_beat = i_fetch_rsp.valid;
  assign rx_cmd_done = rx_beat && (beat_r == BEAT_W'(BEATS - 1));
  assign rx_bad_beat = (i_fetch_rsp.resp == AXI_RESP_SLVERR) ||
                       (i_fetch_rsp.resp == AXI_RESP_DECERR);
  assign rx_err = beat_err_r || rx_bad_beat;
  assign rx_resp = beat_err_r ? beat_resp_r : i_fetch_rsp.resp;
  assign rx_index = rx_index_r;
  assign rx_is_head = rx_desc.head && (cmd_in_burst_r == '0);
  assign rx_length = (rx_cmd[47:32] == '0) ? ptr_t'(1) : ptr_t'(rx_cmd[47:32]);
  assign rx_framing = rx_cmd[7:0] != OP_JOB;

  if (BEATS > 1) begin : g_asm
    assign rx_cmd = {i_fetch_rsp.data, asm_r};
  end else begin : g_no_asm
    assign rx_cmd = i_fetch_rsp.data;
  end

  assign rx_slot = {
    rx_desc.addr[AXI_ADDR_W-1:SLOT_SH+PAGE_W],
    rx_desc.addr[SLOT_SH+:PAGE_W] + PAGE_W'(cmd_in_burst_r)
  };

  // A command is dropped when its burst was cancelled, or when it lies past
  // the end of the job that the head burst turned out to hold.
  assign rx_drop = rx_desc.drop ||
                   (i_skip_valid && (i_skip_ring == rx_desc.ring) &&
                    (i_skip_start == rx_desc.start)) ||
                   ring_move[rx_desc.ring] ||
                   (rx_desc.head && !rx_is_head && past_end_r);

  // The job end registers follow every head command, dropped or not, so
  // that their enables wait for no drop decision. A head that is dropped or
  // flushed leaves the rest of its burst dropped by the descriptor, and the
  // next command kept is again a head.
  assign hdr_seen = rx_cmd_done && rx_is_head;

  always_comb begin
    flush        = 1'b0;
    hdr_valid    = 1'b0;
    hdr_end      = rx_index + rx_length;
    o_push_valid = 1'b0;
    o_push_first = 1'b0;
    o_push_last  = 1'b0;
    if (rx_cmd_done && !rx_drop) begin
      if (rx_err || (rx_is_head && rx_framing)) begin
        flush = 1'b1;
      end else if (rx_is_head) begin
        hdr_valid    = 1'b1;
        o_push_valid = 1'b1;
        o_push_first = 1'b1;
        o_push_last  = rx_length == ptr_t'(1);
      end else begin
        o_push_valid = 1'b1;
        o_push_last  = (rx_index + ptr_t'(1)) == rx_end_r;
      end
    end
  end

  assign o_push_cmd   = rx_cmd;
  assign o_push_ring  = rx_desc.ring;
  assign o_push_index = rx_index;

  // Index of the command being received, kept one cycle ahead. While the
  // queue runs empty it follows the request being formed.
  desc_ptr_t desc_rd_nxt;
  burst_t    cmd_in_burst_nxt;
  logic      desc_empty_nxt;

  always_comb begin
    desc_rd_nxt      = desc_rd_r;
    cmd_in_burst_nxt = cmd_in_burst_r;
    if (rx_beat && i_fetch_rsp.last) begin
      desc_rd_nxt = desc_rd_r + desc_ptr_t'(1);
    end
    if (rx_cmd_done) begin
      cmd_in_burst_nxt = i_fetch_rsp.last ? '0 : cmd_in_burst_r + burst_t'(1);
    end
  end

  assign desc_empty_nxt = (desc_count_r == '0) ||
                          ((desc_count_r == (DESC_W + 1)'(1)) && rx_beat && i_fetch_rsp.last);

  always_ff @(posedge i_clk) begin
    if (desc_empty_nxt) begin
      rx_index_r <= ptr_r[req_ring];
    end else begin
      rx_index_r <= desc_r[desc_rd_nxt].index + ptr_t'(cmd_in_burst_nxt);
    end
  end

  // Job end within the head burst, one cycle ahead. Commands past the job
  // end can only follow the head in its own burst, where rx_end_r less the
  // index equals the job length less cmd_in_burst_r. That compare is made a
  // cycle early, so that the drop decision, and the flush and pointer
  // writes behind it, start at a flop. A head that sets no job end leaves
  // the rest of its burst dropped by the descriptor.
  ptr_t job_len_nxt;

  assign job_len_nxt = hdr_seen ? rx_length : job_len_r;

  always_ff @(posedge i_clk) begin
    job_len_r  <= job_len_nxt;
    past_end_r <= !ahead(job_len_nxt, ptr_t'(cmd_in_burst_nxt));
  end

  always_ff @(posedge i_clk) begin
    if (rx_beat && (BEATS > 1)) begin
      for (int b = 0; b < BEATS - 1; b++) begin
        if (beat_r == BEAT_W'(b)) begin
          asm_r[b*WORD_W+:WORD_W] <= i_fetch_rsp.data;
        end
      end
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        ptr_r[r]         <= '0;
        received_r[r]    <= '0;
        started_end_r[r] <= '0;
      end
      stopped_r      <= '0;
      held_r         <= '0;
      job_count_r    <= '0;
      state_r        <= ST_SELECT;
      cur_ring_r     <= '0;
      cur_start_r    <= '0;
      cur_end_r      <= '0;
      last_ring_r    <= RING_W'(NUM_RINGS - 1);
      req_r          <= '0;
      outstanding_r  <= '0;
      desc_wr_r      <= '0;
      desc_rd_r      <= '0;
      desc_count_r   <= '0;
      beat_r         <= '0;
      cmd_in_burst_r <= '0;
      beat_err_r     <= 1'b0;
      beat_resp_r    <= AXI_RESP_OKAY;
      rx_end_r       <= '0;
      hdr_valid_r    <= 1'b0;
      err_valid_r    <= 1'b0;
    end else begin
      // Request register
      if (req_r.valid && i_fetch_req_ready) begin
        req_r.valid <= 1'b0;
      end
      // The idle request register and the free descriptor slot take the
      // request being formed in every cycle, so that issue_req, which comes
      // late from the receive side, drives only the valid bits and counters.
      if (!req_r.valid) begin
        req_r.addr <= ring_addr_r[req_ring];
        req_r.cmds <= ring_burst_r[req_ring];
      end
      if (desc_count_r != (DESC_W + 1)'(DESC_DEPTH)) begin
        desc_r[desc_wr_r] <= req_desc;
      end
      if (issue_req) begin
        req_r.valid <= 1'b1;
        desc_wr_r   <= desc_wr_r + desc_ptr_t'(1);
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (req_ring == RING_W'(r)) begin
            ptr_r[r] <= ptr_burst_end[r];
          end
        end
        if (state_r == ST_SELECT) begin
          state_r     <= ST_HEAD;
          cur_ring_r  <= req_ring;
          cur_start_r <= ptr_r[req_ring];
          last_ring_r <= req_ring;
        end
      end

      // Job end known from the head command. The receive side drops by
      // past_end_r from the next command, and the fetch side takes the job
      // end one cycle later, still in ST_HEAD, so that the pointer jump
      // starts at a flop.
      if (hdr_seen) begin
        rx_end_r  <= hdr_end;
        hdr_end_r <= hdr_end;
      end
      hdr_valid_r <= hdr_valid && !skip_cur && !drop_cur;
      if (hdr_valid_r) begin
        cur_end_r <= hdr_end_r;
        if (ahead(ptr_r[cur_ring_r], hdr_end_r) || ptr_r[cur_ring_r] == hdr_end_r) begin
          ptr_r[cur_ring_r] <= hdr_end_r;
          state_r           <= ST_SELECT;
        end else begin
          state_r <= ST_BODY;
        end
      end else if (state_r == ST_BODY && ptr_r[cur_ring_r] == cur_end_r) begin
        state_r <= ST_SELECT;
      end

      // Receive counters
      if (rx_beat) begin
        beat_r <= rx_cmd_done ? '0 : beat_r + BEAT_W'(1);
        if (rx_cmd_done) begin
          beat_err_r <= 1'b0;
          cmd_in_burst_r <= i_fetch_rsp.last ? '0 : cmd_in_burst_r + burst_t'(1);
        end else if (rx_bad_beat && !beat_err_r) begin
          beat_err_r  <= 1'b1;
          beat_resp_r <= i_fetch_rsp.resp;
        end
      end

      // Descriptor count and outstanding commands
      desc_count_r  <= desc_count_r + (DESC_W + 1)'(issue_req) -
                       (DESC_W + 1)'(rx_beat && i_fetch_rsp.last);
      outstanding_r <= outstanding_r + (issue_req ? FREE_W'(ring_burst_r[req_ring]) : '0) -
                       FREE_W'(rx_cmd_done);
      if (rx_beat && i_fetch_rsp.last) begin
        desc_rd_r <= desc_rd_r + desc_ptr_t'(1);
      end

      if (o_push_valid) begin
        received_r[rx_desc.ring] <= rx_index + ptr_t'(1);
      end
      if (o_push_valid && o_push_first) begin
        job_count_r <= job_count_r + JOB_NUM_W'(1);
      end

      // Cancel the aborted job's reads and move past it
      if (i_skip_valid) begin
        for (int d = 0; d < DESC_DEPTH; d++) begin
          if (desc_queued[d] && desc_r[d].ring == i_skip_ring && desc_r[d].start == i_skip_start) begin
            desc_r[d].drop <= 1'b1;
          end
        end
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (skip_moves_ptr[r]) begin
            ptr_r[r] <= i_skip_end;
          end
          if (skip_moves_rcv[r]) begin
            received_r[r] <= i_skip_end;
          end
        end
        if (skip_cur) begin
          state_r <= ST_SELECT;
        end
      end

      // Fetch or framing error: drop every read in flight and rewind
      if (flush) begin
        for (int d = 0; d < DESC_DEPTH; d++) begin
          desc_r[d].drop <= 1'b1;
        end
        if (state_r != ST_SELECT) begin
          ptr_r[cur_ring_r] <= cur_start_r;
        end
        ptr_r[rx_desc.ring]     <= rx_desc.start;
        stopped_r[rx_desc.ring] <= 1'b1;
        state_r                  <= ST_SELECT;
        hdr_valid_r              <= 1'b0;
        err_valid_r              <= 1'b1;
        err_axi_r                <= rx_err;
        err_ring_r               <= rx_desc.ring;
        err_index_r              <= rx_index;
        err_id_r                 <= rx_err ? i_fetch_rsp.id : '0;
        err_addr_r               <= rx_err ? rx_slot : '0;
        err_resp_r               <= rx_err ? rx_resp : AXI_RESP_OKAY;
        err_job_r                <= job_count_r - JOB_NUM_W'(1);
        err_started_r            <= !rx_is_head;
      end else if (err_valid_r && i_err_ready) begin
        err_valid_r <= 1'b0;
      end

      // A job dropped at issue is the first of its ring not started, so the
      // ring is fetched again from the end of its last started job. Commands
      // of a moved ring already pushed are dropped at issue.
      for (int d = 0; d < DESC_DEPTH; d++) begin
        if (desc_queued[d] && ring_move[desc_r[d].ring]) begin
          desc_r[d].drop <= 1'b1;
        end
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (i_drop_valid && i_drop_ring == RING_W'(r)) begin
          ptr_r[r] <= started_end_r[r];
        end
      end
      if (drop_cur) begin
        state_r <= ST_SELECT;
      end

      // End of the last started job per ring
      if (i_start_valid) begin
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (i_start_ring == RING_W'(r)) begin
            started_end_r[r] <= i_start_end;
          end
        end
      end

      // An enable written during the abort clears the stopped mark while the
      // ring's pointer still stands at the aborted job's start, so the ring
      // is held out of selection until the skip moves it past the job
      if (i_err_abort) begin
        held_r[err_ring_r] <= 1'b1;
      end
      if (i_skip_valid) begin
        held_r[i_skip_ring] <= 1'b0;
      end

      // A stopped ring stays out of selection until its enable is seen low
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!i_ring_cfg[r].enable && !(flush && rx_desc.ring == RING_W'(r))) begin
          stopped_r[r] <= 1'b0;
        end
      end

      // Host position write
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (i_ring_ptr_load[r]) begin
          ptr_r[r]         <= i_ring_ptr_value;
          received_r[r]    <= i_ring_ptr_value;
          started_end_r[r] <= i_ring_ptr_value;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_ring_move           = ring_move;
  assign o_fetch_req           = req_r;
  assign o_stopped             = stopped_r;
  assign o_err_valid           = err_valid_r;
  assign o_err_entry.cause     = err_axi_r ? ERR_AXI_FETCH : ERR_FRAMING;
  assign o_err_entry.ring      = err_ring_r;
  assign o_err_entry.cmd_index = err_index_r;
  assign o_err_entry.id        = err_id_r;
  assign o_err_entry.addr      = {err_addr_r, SLOT_SH'(0)};
  assign o_err_entry.resp      = err_resp_r;
  assign o_err_job             = err_job_r;
  assign o_err_started         = err_started_r;
  assign o_busy                = (state_r != ST_SELECT) || (desc_count_r != '0) || req_r.valid;

  // The host sees the pointer of commands already read, so that it never
  // reuses a slot whose read is still in flight, and only of started jobs,
  // so that a job dropped at issue is fetched again from slots not yet given
  // back
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ptr
    assign o_fetch_ptr[r] = ahead(received_r[r], started_end_r[r]) ? started_end_r[r] :
                                                                    received_r[r];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_req.valid && !i_fetch_req_ready |=> o_fetch_req.valid && $stable(
    o_fetch_req
  ));

  a_req_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_req.valid |-> o_fetch_req.cmds != '0 && o_fetch_req.cmds <= burst_t'(FETCH_MAX_CMDS) &&
                          o_fetch_req.addr[SLOT_SH-1:0] == '0);

  a_req_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_req.valid |-> int'(o_fetch_req.addr[SLOT_SH+:PAGE_W]) + int'(o_fetch_req.cmds) <=
                          PAGE_CMDS);

  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_req |-> int'(ring_burst_r[req_ring]) <= int'(credit));

  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(outstanding_r) <= int'(i_buf_free) + int'(o_push_valid));

  a_rx_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rx_beat |-> rx_index_r == rx_desc.index + ptr_t'(cmd_in_burst_r));

  a_past_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rx_beat && rx_desc.head && !rx_is_head && !rx_desc.drop |->
    past_end_r == !ahead(rx_end_r, rx_index_r));

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_rsp.valid |-> desc_count_r != '0);

  a_hdr_in_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_valid |-> state_r == ST_HEAD);

  a_hdr_applied_in_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_valid_r |-> state_r == ST_HEAD);

  // The stale count marks what is in flight at a move, which holds only
  // while nothing of the moving ring is pushed in that cycle
  a_no_push_on_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push_valid |-> !ring_move[rx_desc.ring]);

  a_one_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |-> !err_valid_r);

  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
    o_err_entry
  ));

  a_err_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_abort |-> o_err_valid && i_err_ready && o_err_started);

  // Every read of a held ring was dropped by the flush of its error
  a_held_no_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_req |-> !held_r[req_ring]);

  a_held_no_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push_valid |-> !held_r[o_push_ring]);

`ifndef SYNTHESIS
  // Ring and start of the last JOB pushed
  logic [RING_W-1:0] last_job_ring_q;
  ptr_t              last_job_start_q;

  always_ff @(posedge i_clk) begin
    if (o_push_valid && o_push_first) begin
      last_job_ring_q  <= o_push_ring;
      last_job_start_q <= o_push_index;
    end
  end

  // Reads return in request order on one ID, a job's body is requested
  // before the next head, and a flush drops every later read. An error past
  // a head therefore belongs to the JOB pushed last, which job_count_r counts.
  a_err_last_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush && !rx_is_head |-> rx_desc.ring == last_job_ring_q && rx_desc.start == last_job_start_q);
`endif

endmodule
