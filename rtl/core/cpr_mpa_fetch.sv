// ============================================================================
// cpr_mpa_fetch.sv  Two-port operand fetch with in-order return
// ============================================================================
module cpr_mpa_fetch
  import cpr_pkg::*;
  import cpr_core_pkg::*;
  import cpr_mpa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // K steps to fetch
  input  logic      i_step_valid,
  input  mpa_step_t i_step,
  output logic      o_step_ready,

  // Read ports
  output gb_rd_req_t [OPA_PORTS-1:0] o_rd_req,
  input  logic       [OPA_PORTS-1:0] i_rd_ready,
  input  gb_rd_rsp_t [OPA_PORTS-1:0] i_rd_rsp,

  // Words in stream order, o_word[1] only behind o_word[0]. MXFP8 rows
  // leave as their integers n with the adjustment A.
  output logic       [FETCH_WORDS-1:0] o_word_valid,
  output word_t      [FETCH_WORDS-1:0] o_word,
  output exp_adj_t   [FETCH_WORDS-1:0] o_word_adjust,
  output fetch_tag_t [FETCH_WORDS-1:0] o_word_tag,
  input  logic       [FETCH_WORDS-1:0] i_word_pop,

  output logic o_busy
);

  localparam int unsigned COUNT_W = $clog2(FETCH_SLOTS + 1);
  localparam int unsigned ASSIGN_W = $clog2(OPA_PORTS + 1);
  localparam int unsigned POP_W = $clog2(FETCH_WORDS + 1);
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ASSIGN_W-1:0] assign_cnt_t;

  // ==========================================================================
  // Address walker
  // ==========================================================================
  // A step is two runs of words, the stationary tile and then the streamed
  // tile. Two consecutive words of one run go out per cycle at most.
  logic                        walk_valid_r;
  logic                        walk_streamed_r;
  tile_word_t                  walk_index_r;
  gaddr_t                      walk_addr_r;
  tile_word_t                  walk_words_r;
  logic                        walk_fp_r;
  op_fmt_e                     walk_fmt_r;
  gaddr_t                      next_addr_r;
  tile_word_t                  next_words_r;
  logic                        next_fp_r;
  op_fmt_e                     next_fmt_r;

  tile_word_t                  remaining;
  logic        [OPA_PORTS-1:0] cand_valid;
  gaddr_t      [OPA_PORTS-1:0] cand_addr;
  fetch_tag_t  [OPA_PORTS-1:0] cand_tag;
  assign_cnt_t                 assign_cnt;
  logic                        run_done;
  logic                        step_done;

  assign remaining            = walk_words_r - walk_index_r;
  assign cand_valid[0]        = walk_valid_r;
  assign cand_valid[1]        = walk_valid_r && (remaining >= tile_word_t'(2));
  assign cand_addr[0]         = walk_addr_r;
  assign cand_addr[1]         = walk_addr_r + gaddr_t'(1);

  assign cand_tag[0].streamed = walk_streamed_r;
  assign cand_tag[0].fp       = walk_fp_r;
  assign cand_tag[0].fmt      = walk_fmt_r;
  assign cand_tag[0].index    = walk_index_r;
  assign cand_tag[0].tile_end = (remaining == tile_word_t'(1));
  assign cand_tag[1].streamed = walk_streamed_r;
  assign cand_tag[1].fp       = walk_fp_r;
  assign cand_tag[1].fmt      = walk_fmt_r;
  assign cand_tag[1].index    = walk_index_r + tile_word_t'(1);
  assign cand_tag[1].tile_end = (remaining == tile_word_t'(2));

  assign run_done             = (assign_cnt != '0) && (tile_word_t'(assign_cnt) == remaining);
  assign step_done            = run_done && walk_streamed_r;
  assign o_step_ready         = !walk_valid_r || step_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
    end else if (i_step_valid && o_step_ready) begin
      walk_valid_r <= 1'b1;
    end else if (step_done) begin
      walk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step_valid && o_step_ready) begin
      walk_streamed_r <= 1'b0;
      walk_index_r    <= '0;
      walk_addr_r     <= i_step.stat_addr;
      walk_words_r    <= mx_tile_words(i_step.stat_fmt, i_step.stat_rows);
      walk_fp_r       <= i_step.stat_fp;
      walk_fmt_r      <= i_step.stat_fmt;
      next_addr_r     <= i_step.strm_addr;
      next_words_r    <= mx_tile_words(i_step.strm_fmt, i_step.strm_rows);
      next_fp_r       <= i_step.strm_fp;
      next_fmt_r      <= i_step.strm_fmt;
    end else if (run_done) begin
      walk_streamed_r <= 1'b1;
      walk_index_r    <= '0;
      walk_addr_r     <= next_addr_r;
      walk_words_r    <= next_words_r;
      walk_fp_r       <= next_fp_r;
      walk_fmt_r      <= next_fmt_r;
    end else begin
      walk_index_r <= walk_index_r + tile_word_t'(assign_cnt);
      walk_addr_r  <= walk_addr_r + gaddr_t'(assign_cnt);
    end
  end

  // ==========================================================================
  // Port assignment
  // ==========================================================================
  // A request stays on its port until taken. The next words of the stream go
  // to whichever ports are free, so one operand can use both ports.
  logic       [OPA_PORTS-1:0] req_valid_r;
  gaddr_t     [OPA_PORTS-1:0] req_addr_r;
  logic       [OPA_PORTS-1:0] port_free;
  logic       [OPA_PORTS-1:0] port_load;
  gaddr_t     [OPA_PORTS-1:0] port_addr;
  fetch_tag_t [OPA_PORTS-1:0] port_tag;
  count_t                     used_r;
  count_t                     slots_free;
  slot_t                      alloc_ptr_r;
  slot_t      [OPA_PORTS-1:0] port_slot;

  assign port_free[0] = !req_valid_r[0] || i_rd_ready[0];
  assign port_free[1] = !req_valid_r[1] || i_rd_ready[1];
  assign slots_free   = count_t'(FETCH_SLOTS) - used_r;

  always_comb begin
    port_load  = '0;
    port_addr  = cand_addr;
    port_tag   = cand_tag;
    port_slot  = {alloc_ptr_r + slot_t'(1), alloc_ptr_r};
    assign_cnt = '0;
    if (cand_valid[0] && slots_free != '0 && (port_free[0] || port_free[1])) begin
      assign_cnt = assign_cnt_t'(1);
      if (port_free[0]) begin
        port_load[0] = 1'b1;
        if (cand_valid[1] && port_free[1] && slots_free >= count_t'(2)) begin
          port_load[1] = 1'b1;
          assign_cnt   = assign_cnt_t'(2);
        end
      end else begin
        port_load[1] = 1'b1;
        port_addr[1] = cand_addr[0];
        port_tag[1]  = cand_tag[0];
        port_slot[1] = alloc_ptr_r;
      end
    end
  end

  for (genvar p = 0; p < OPA_PORTS; p++) begin : g_port
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_valid_r[p] <= 1'b0;
      end else if (port_load[p]) begin
        req_valid_r[p] <= 1'b1;
      end else if (i_rd_ready[p]) begin
        req_valid_r[p] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (port_load[p]) begin
        req_addr_r[p] <= port_addr[p];
      end
    end

    assign o_rd_req[p].valid = req_valid_r[p];
    assign o_rd_req[p].addr  = req_addr_r[p];
  end

  // ==========================================================================
  // Response register
  // ==========================================================================
  // The MXFP8 conversion takes most of a cycle, so it is split around this
  // register: the largest binade of the word is found ahead of it and the
  // elements are rounded behind it.
  gb_rd_rsp_t   [OPA_PORTS-1:0] rsp_r;
  e4m3_binade_t [OPA_PORTS-1:0] rsp_top_r;
  logic         [OPA_PORTS-1:0] rsp_live_r;

  for (genvar p = 0; p < OPA_PORTS; p++) begin : g_rsp
    e4m3_binade_t top;
    logic         live;

    cpr_fp8_top u_top (
      .i_word  (i_rd_rsp[p].data),
      .i_masked(1'b0),
      .o_top   (top),
      .o_live  (live)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rsp_r[p].valid <= 1'b0;
      end else begin
        rsp_r[p].valid <= i_rd_rsp[p].valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_rsp[p].valid) begin
        rsp_r[p].data <= i_rd_rsp[p].data;
        rsp_top_r[p]  <= top;
        rsp_live_r[p] <= live;
      end
    end
  end

  // ==========================================================================
  // Outstanding slots per port
  // ==========================================================================
  // Each port returns in request order, so a list of slot numbers per port
  // tells where its next data word belongs.
  slot_t  pend_slot_r[OPA_PORTS] [FETCH_SLOTS];
  slot_t  pend_wr_r  [OPA_PORTS];
  slot_t  pend_rd_r  [OPA_PORTS];
  count_t pend_cnt_r [OPA_PORTS];

  for (genvar p = 0; p < OPA_PORTS; p++) begin : g_pend
    always_ff @(posedge i_clk) begin
      if (port_load[p]) begin
        pend_slot_r[p][pend_wr_r[p]] <= port_slot[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_wr_r[p]  <= '0;
        pend_rd_r[p]  <= '0;
        pend_cnt_r[p] <= '0;
      end else begin
        if (port_load[p]) begin
          pend_wr_r[p] <= pend_wr_r[p] + slot_t'(1);
        end
        if (rsp_r[p].valid) begin
          pend_rd_r[p] <= pend_rd_r[p] + slot_t'(1);
        end
        pend_cnt_r[p] <= pend_cnt_r[p] + count_t'(port_load[p]) - count_t'(rsp_r[p].valid);
      end
    end
  end

  // ==========================================================================
  // MXFP8 rows onto their integer grid
  // ==========================================================================
  // Both the stationary and the streamed tiles take the converted words. A
  // TMATMUL operand is never masked.
  word_t                      data_r     [FETCH_SLOTS];
  exp_adj_t                   adjust_r   [FETCH_SLOTS];
  fetch_tag_t                 tag_r      [FETCH_SLOTS];

  slot_t      [OPA_PORTS-1:0] rsp_slot;
  fetch_tag_t [OPA_PORTS-1:0] rsp_tag;
  logic       [OPA_PORTS-1:0] rsp_grid;
  word_t      [OPA_PORTS-1:0] rsp_word;
  exp_adj_t   [OPA_PORTS-1:0] rsp_adjust;

  for (genvar p = 0; p < OPA_PORTS; p++) begin : g_grid
    elem_t    [BLOCK-1:0] grid_elem;
    exp_adj_t             grid_adjust;

    cpr_fp8_round u_round (
      .i_word  (rsp_r[p].data),
      .i_masked(1'b0),
      .i_top   (rsp_top_r[p]),
      .i_live  (rsp_live_r[p]),
      .o_elem  (grid_elem),
      .o_adjust(grid_adjust)
    );

    assign rsp_slot[p] = pend_slot_r[p][pend_rd_r[p]];
    assign rsp_tag[p]  = tag_r[rsp_slot[p]];
    assign rsp_grid[p] = rsp_tag[p].fp && rsp_tag[p].fmt == FMT_MXINT8 && rsp_tag[p].index != '0;
    assign rsp_word[p] = rsp_grid[p] ? word_t'(grid_elem) : rsp_r[p].data;

    always_comb begin
      if (!rsp_tag[p].fp) begin
        rsp_adjust[p] = '0;
      end else if (rsp_tag[p].fmt == FMT_MXINT4) begin
        rsp_adjust[p] = E2M1_ADJUST;
      end else begin
        rsp_adjust[p] = grid_adjust;
      end
    end
  end

  // ==========================================================================
  // Return buffer
  // ==========================================================================
  logic       [FETCH_SLOTS-1:0] ready_r;
  slot_t                        read_ptr_r;
  slot_t                        read_next;
  logic       [      POP_W-1:0] pop_cnt;
  logic       [FETCH_SLOTS-1:0] set_ready;
  logic       [FETCH_SLOTS-1:0] clr_ready;
  slot_t                        head_ptr;
  slot_t                        head_next;
  logic       [FETCH_SLOTS-1:0] head_ready;
  logic       [FETCH_WORDS-1:0] head_valid_r;
  fetch_tag_t [FETCH_WORDS-1:0] head_tag_r;

  assign read_next = read_ptr_r + slot_t'(1);
  assign pop_cnt   = {1'b0, i_word_pop[0]} + {1'b0, i_word_pop[1]};
  assign head_ptr  = read_ptr_r + slot_t'(pop_cnt);
  assign head_next = head_ptr + slot_t'(1);

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < OPA_PORTS; p++) begin
      if (port_load[p]) begin
        tag_r[port_slot[p]] <= port_tag[p];
      end
      if (rsp_r[p].valid) begin
        data_r[rsp_slot[p]]   <= rsp_word[p];
        adjust_r[rsp_slot[p]] <= rsp_adjust[p];
      end
    end
  end

  // Adjustments travel beside their words
  always_comb begin
    o_word_adjust[0] = adjust_r[read_ptr_r];
    o_word_adjust[1] = adjust_r[read_next];
  end

  always_comb begin
    set_ready = '0;
    clr_ready = '0;
    for (int p = 0; p < OPA_PORTS; p++) begin
      if (rsp_r[p].valid) begin
        set_ready[rsp_slot[p]] = 1'b1;
      end
    end
    if (i_word_pop[0]) begin
      clr_ready[read_ptr_r] = 1'b1;
    end
    if (i_word_pop[1]) begin
      clr_ready[read_next] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r     <= '0;
      read_ptr_r  <= '0;
      alloc_ptr_r <= '0;
      used_r      <= '0;
    end else begin
      ready_r     <= (ready_r & ~clr_ready) | set_ready;
      read_ptr_r  <= head_ptr;
      alloc_ptr_r <= alloc_ptr_r + slot_t'(assign_cnt);
      used_r      <= used_r + count_t'(assign_cnt) - count_t'(pop_cnt);
    end
  end

  // Valid bits and tags of the head words are looked up a cycle ahead, at
  // the next read pointer, so that the pops start from flops. A tag is
  // written at least a cycle before its slot's response, so the copy is
  // stale only while its word is not valid.

  // Pops never clear a slot under the next pointer
  assign head_ready = ready_r | set_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
    end else begin
      head_valid_r[0] <= head_ready[head_ptr];
      head_valid_r[1] <= head_ready[head_ptr] && head_ready[head_next];
    end
  end

  always_ff @(posedge i_clk) begin
    head_tag_r[0] <= tag_r[head_ptr];
    head_tag_r[1] <= tag_r[head_next];
  end

  assign o_word_valid    = head_valid_r;
  assign o_word[0]       = data_r[read_ptr_r];
  assign o_word[1]       = data_r[read_next];
  assign o_word_tag      = head_tag_r;

  assign o_busy          = walk_valid_r || (used_r != '0) || (req_valid_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar p = 0; p < OPA_PORTS; p++) begin : g_assert
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req[p].valid && !i_rd_ready[p] |=> o_rd_req[p].valid && $stable(
      o_rd_req[p].addr
    ));

    a_rsp_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_rsp[p].valid |-> pend_cnt_r[p] != '0);

    a_pend_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_cnt_r[p] <= count_t'(FETCH_SLOTS));

    a_no_x_rsp_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_rd_rsp[p].valid
    ) && !$isunknown(
      i_rd_ready[p]
    ));
  end

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= count_t'(FETCH_SLOTS));

  // Every used slot is either waiting on a port or holds data
  a_slots_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_r == pend_cnt_r[0] + pend_cnt_r[1] + count_t'($countones(
    ready_r
  )));

  // The registered head matches the buffer at the read pointer
  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid[0] == ready_r[read_ptr_r] &&
      o_word_valid[1] == (ready_r[read_ptr_r] && ready_r[read_next]));

  a_head_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_word_valid[0] |-> o_word_tag[0] == tag_r[read_ptr_r]) and
    (o_word_valid[1] |-> o_word_tag[1] == tag_r[read_next]));

  a_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_pop[1] |-> i_word_pop[0]);

  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_word_pop[0] |-> o_word_valid[0]) and (i_word_pop[1] |-> o_word_valid[1]));

  // MXFP8 rows enter as n within -120 to 120 and A within -15 to 2
  for (genvar p = 0; p < OPA_PORTS; p++) begin : g_assert_grid
    for (genvar e = 0; e < BLOCK; e++) begin : g_elem
      a_grid_elem :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_r[p].valid && rsp_grid[p] |->
          elem_t'(rsp_word[p][e*ELEM_W+:ELEM_W]) >= -elem_t'(120) &&
          elem_t'(rsp_word[p][e*ELEM_W+:ELEM_W]) <= elem_t'(120));
    end

    a_grid_adjust :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_r[p].valid && rsp_grid[p] |->
        rsp_adjust[p] >= -exp_adj_t'(15) && rsp_adjust[p] <= exp_adj_t'(2));
  end

  a_step_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_step_valid && !o_step_ready |=> i_step_valid && $stable(
    i_step
  ));

endmodule
