// ============================================================================
// cpr_ppa_fetch.sv  PPA operand reads: records and row streams
// ============================================================================
module cpr_ppa_fetch
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_ppa_pkg::*;
#(
  localparam int unsigned IN_POP_W  = $clog2(IN_BEAT_WORDS + 1),
  localparam int unsigned IN_CNT_W  = $clog2(IN_FIFO_DEPTH + 1),
  localparam int unsigned AUX_CNT_W = $clog2(AUX_FIFO_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_abort,

  // Commands in issue order
  input  logic     i_cmd_valid,
  input  ppa_cmd_t i_cmd,
  output logic     o_cmd_pop,

  // Tile records, oldest first, with their vector words
  output logic      o_rec_valid,
  output tile_rec_t o_rec,
  output word_t     o_rec_words[REC_WORDS],
  input  logic      i_rec_pop,

  // A TMATMUL closed by the MPA before its last tile
  input logic    i_close,
  input cmd_id_t i_close_id,

  // POST input and auxiliary (combine, cos and sin) row streams
  output stream_t                 o_in_head  [IN_BEAT_WORDS],
  output logic    [ IN_CNT_W-1:0] o_in_count,
  input  logic    [ IN_POP_W-1:0] i_in_pop,
  output stream_t                 o_aux_head [AUX_TABLES],
  output logic    [AUX_CNT_W-1:0] o_aux_count,
  input  logic    [AUX_POP_W-1:0] i_aux_pop,

  // gbuf read port
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp,

  output logic o_busy
);

  // ==========================================================================
  // Types
  // ==========================================================================
  localparam int unsigned PEND_W = $clog2(HDR_READS + 1);
  localparam int unsigned FLIGHT_W = $clog2(RD_FLIGHT + 1);
  localparam int unsigned STEP_IN_EXP = 0;
  localparam int unsigned STEP_IN_WORD = 1;
  localparam int unsigned STEP_AUX_EXP = 1 + FI32_ROW_WORDS;
  localparam int unsigned STEP_AUX_ROW = 3 + FI32_ROW_WORDS;
  localparam int unsigned STEP_W = $clog2(ROW_STEPS);
  localparam int unsigned VWORD_W = $clog2(VEC_WORDS);
  localparam int unsigned REC_SLOTS = 2;
  localparam int unsigned REC_CNT_W = $clog2(REC_SLOTS + 1);
  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);

  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [STEP_W-1:0] step_t;
  // Record slot, named by the one-bit select of a read tag
  typedef logic slot_t;

  // ==========================================================================
  // Tile walker
  // ==========================================================================
  logic       tile_valid;
  tile_rec_t  rec;
  // The lane flag and offset of a place travel in the record
  /* verilator lint_off UNUSEDSIGNAL */
  vec_place_t bias_place;
  vec_place_t scale_place;
  /* verilator lint_on UNUSEDSIGNAL */
  row_job_t   job;
  logic       job_need;
  logic       build;
  logic       walk_busy;

  cpr_ppa_walk u_walk (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_abort      (i_abort),
    .i_cmd_valid  (i_cmd_valid),
    .i_cmd        (i_cmd),
    .o_cmd_pop    (o_cmd_pop),
    .i_close      (i_close),
    .i_close_id   (i_close_id),
    .o_tile_valid (tile_valid),
    .o_rec        (rec),
    .o_bias_place (bias_place),
    .o_scale_place(scale_place),
    .o_job        (job),
    .o_job_need   (job_need),
    .i_build      (build),
    .o_busy       (walk_busy)
  );

  // ==========================================================================
  // Record slots
  // ==========================================================================
  logic [HDR_READS-1:0] hdr_mask_r;
  slot_t                hdr_slot_r;
  gaddr_t               hdr_bias_r;
  gaddr_t               hdr_scale_r;
  logic [HDR_READS-1:0] new_mask;
  logic [REC_CNT_W-1:0] rec_count_r;
  slot_t                wr_slot_r;
  slot_t                rd_slot_r;
  tile_rec_t            slot_rec_r    [REC_SLOTS];
  // Bias and rescale values are held apart, each under 4,096 bits of flops
  fi32_t [BLOCK-1:0]    bias_vals_r   [REC_SLOTS];
  fi32_t [BLOCK-1:0]    scale_vals_r  [REC_SLOTS];
  pend_t                slot_pend_r   [REC_SLOTS];
  logic [REC_SLOTS-1:0] slot_issued_r;
  logic [HDR_READS-1:0] hdr_mask_nxt;
  logic [REC_CNT_W-1:0] rec_count_nxt;
  slot_t                wr_slot_nxt;
  slot_t                rd_slot_nxt;
  pend_t                slot_pend_nxt [REC_SLOTS];
  logic [REC_SLOTS-1:0] slot_issued_nxt;
  logic [REC_SLOTS-1:0] slot_ready;
  logic                 rec_valid_r;
  logic                 job_ready;
  logic                 hdr_load;
  logic                 rsp_hdr;
  rd_tag_t              rsp_tag;

  always_comb begin
    for (int w = 0; w < VEC_WORDS; w++) begin
      new_mask[w]             = row_cnt_t'(w) < bias_place.words;
      new_mask[VEC_WORDS + w] = row_cnt_t'(w) < scale_place.words;
    end
  end

  // Header words are stored from the slice's first value on. Value j of the
  // tile is element (offset + j) of the slice's words, so a word is turned
  // by the offset and each value takes it from one of two words.
  logic                           rsp_scale;
  logic  [      VWORD_W-1:0]      rsp_word;
  vofs_t                          rsp_offset;
  fi32_t [FI32_PER_WORD-1:0]      rsp_values;
  fi32_t [FI32_PER_WORD-1:0]      rsp_turned;
  logic  [        BLOCK-1:0]      rsp_hit;

  always_comb begin
    rsp_scale  = (int'(rsp_tag.index) >= VEC_WORDS);
    rsp_word   = rsp_scale ? VWORD_W'(int'(rsp_tag.index) - VEC_WORDS) : VWORD_W'(rsp_tag.index);
    rsp_offset = rsp_scale ? slot_rec_r[rsp_tag.sel].scale.offset :
                             slot_rec_r[rsp_tag.sel].bias.offset;
    rsp_values = i_rd_rsp.data;
    for (int r = 0; r < FI32_PER_WORD; r++) begin
      rsp_turned[r] = rsp_values[vofs_t'(r)+rsp_offset];
    end
    for (int j = 0; j < BLOCK; j++) begin
      if (int'(rsp_offset) + j % FI32_PER_WORD < FI32_PER_WORD) begin
        rsp_hit[j] = (int'(rsp_word) == j / FI32_PER_WORD);
      end else begin
        rsp_hit[j] = (int'(rsp_word) == j / FI32_PER_WORD + 1);
      end
    end
  end

  assign build = tile_valid && (hdr_mask_r == '0) && (rec_count_r != REC_CNT_W'(REC_SLOTS)) &&
                 job_ready;

  always_ff @(posedge i_clk) begin
    if (build) begin
      slot_rec_r[wr_slot_r] <= rec;
      hdr_slot_r            <= wr_slot_r;
      hdr_bias_r            <= bias_place.word0;
      hdr_scale_r           <= scale_place.word0;
    end
    for (int j = 0; j < BLOCK; j++) begin
      if (rsp_hdr && rsp_hit[j]) begin
        if (rsp_scale) begin
          scale_vals_r[rsp_tag.sel][j] <= rsp_turned[j%FI32_PER_WORD];
        end else begin
          bias_vals_r[rsp_tag.sel][j] <= rsp_turned[j%FI32_PER_WORD];
        end
      end
    end
  end

  // Lowest header read still to issue
  logic [HDR_IDX_W-1:0] hdr_index;
  gaddr_t               hdr_addr;
  logic [HDR_READS-1:0] hdr_left;

  always_comb begin
    hdr_index = '0;
    for (int w = HDR_READS - 1; w >= 0; w--) begin
      if (hdr_mask_r[w]) begin
        hdr_index = HDR_IDX_W'(w);
      end
    end
    hdr_addr = (int'(hdr_index) < VEC_WORDS) ? hdr_bias_r + gaddr_t'(hdr_index)
                                              : hdr_scale_r + gaddr_t'(hdr_index) -
                                                gaddr_t'(VEC_WORDS);
    hdr_left = hdr_mask_r & ~(HDR_READS'(1) << hdr_index);
  end

  // Next slot state
  always_comb begin
    hdr_mask_nxt    = hdr_mask_r;
    wr_slot_nxt     = wr_slot_r;
    rd_slot_nxt     = rd_slot_r;
    slot_issued_nxt = slot_issued_r;
    if (build) begin
      hdr_mask_nxt               = new_mask;
      wr_slot_nxt                = !wr_slot_r;
      slot_issued_nxt[wr_slot_r] = (new_mask == '0);
    end else if (hdr_load) begin
      hdr_mask_nxt = hdr_left;
      if (hdr_left == '0) begin
        slot_issued_nxt[hdr_slot_r] = 1'b1;
      end
    end
    if (i_rec_pop) begin
      rd_slot_nxt                = !rd_slot_r;
      slot_issued_nxt[rd_slot_r] = 1'b0;
    end
    rec_count_nxt = rec_count_r + REC_CNT_W'(build) - REC_CNT_W'(i_rec_pop);
    for (int s = 0; s < REC_SLOTS; s++) begin
      slot_pend_nxt[s] = slot_pend_r[s] + pend_t'(hdr_load && hdr_slot_r == slot_t'(s)) -
                         pend_t'(rsp_hdr && rsp_tag.sel == slot_t'(s));
      slot_ready[s]    = slot_issued_nxt[s] && (slot_pend_nxt[s] == '0);
    end
  end

  // The record valid is registered from the next slot state. It feeds the
  // drain ready, which selects the read address of every accumulator buffer
  // macro, and is too late there as a decode of the slot registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_mask_r    <= '0;
      rec_count_r   <= '0;
      wr_slot_r     <= 1'b0;
      rd_slot_r     <= 1'b0;
      slot_issued_r <= '0;
      slot_pend_r   <= '{default: '0};
      rec_valid_r   <= 1'b0;
    end else begin
      hdr_mask_r    <= hdr_mask_nxt;
      rec_count_r   <= rec_count_nxt;
      wr_slot_r     <= wr_slot_nxt;
      rd_slot_r     <= rd_slot_nxt;
      slot_issued_r <= slot_issued_nxt;
      slot_pend_r   <= slot_pend_nxt;
      rec_valid_r   <= (rec_count_nxt != '0) && slot_ready[rd_slot_nxt];
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec       = slot_rec_r[rd_slot_r];

  for (genvar w = 0; w < FI32_ROW_WORDS; w++) begin : g_rec_word
    assign o_rec_words[w] = bias_vals_r[rd_slot_r][w*FI32_PER_WORD+:FI32_PER_WORD];
    assign o_rec_words[FI32_ROW_WORDS+w] =
        scale_vals_r[rd_slot_r][w*FI32_PER_WORD+:FI32_PER_WORD];
  end

  // ==========================================================================
  // Row jobs
  // ==========================================================================
  logic     job_push;
  logic     job_valid;
  row_job_t job_head;
  logic     job_pop;
  logic [JOB_CNT_W-1:0] job_count;

  assign job_push = build && job_need;

  cpr_fifo #(
    .WIDTH($bits(row_job_t)),
    .DEPTH(JOB_DEPTH)
  ) u_jobs (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(job_push),
    .o_push_ready(job_ready),
    .i_push_data (job),
    .o_pop_valid (job_valid),
    .i_pop_ready (job_pop),
    .o_pop_data  (job_head),
    .o_count     (job_count)
  );

  // ==========================================================================
  // Row walker
  // ==========================================================================
  // The reads of one row go out in step order: the input exponent word, the
  // input words, the auxiliary exponent words and the auxiliary row words.
  // Exponent words land in latches, and each row word enters its stream
  // with its exponent byte. The last step always ends its row, so it has no
  // done flop.
  logic                 row_active_r;
  // The rotary row of a job loads the position register
  /* verilator lint_off UNUSEDSIGNAL */
  row_job_t             job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  row_cnt_t             row_r;
  row_idx_t             rot_pos_r;
  logic                 rot_wrap_r;
  gaddr_t               cos_r;
  gaddr_t               sin_r;
  gaddr_t               cos_addr;
  gaddr_t               sin_addr;
  logic [ROW_STEPS-2:0] done_r;
  logic                 first_row_r;
  logic                 group_row_r;
  logic                 final_row_r;
  logic [ROW_STEPS-1:0] steps;
  logic                 next_first;
  logic                 next_group;
  logic [ROW_STEPS-1:0] left;
  logic                 job_first_r;
  gaddr_t               in_addr_r;
  logic                 in_read_r;
  gaddr_t               in_next;
  gaddr_t               cmb_addr_r;
  logic                 cmb_read_r;
  gaddr_t               cmb_next;
  gaddr_t               rot_addr;
  step_t                step;
  logic                 step_any;
  gaddr_t               step_addr;
  rd_tag_t              step_tag;
  logic                 step_in;
  logic                 step_aux;
  logic                 step_cmb;
  logic                 step_last;
  logic                 step_ok;
  logic                 row_load;
  logic                 row_done;
  logic                 job_end;
  logic [IN_CNT_W-1:0]  in_reserved_r;
  logic [AUX_CNT_W-1:0] aux_reserved_r;

  // Operand addresses formed a cycle late
  always_comb begin
    in_next  = job_first_r ? job_r.in_addr :
               in_read_r   ? in_addr_r + gaddr_t'(1) : in_addr_r;
    cmb_next = job_first_r ? job_r.cmb_addr :
               cmb_read_r  ? cmb_addr_r + gaddr_t'(1) : cmb_addr_r;
    cos_addr = job_first_r ? job_r.cos_addr : rot_wrap_r ? cos_r + job_r.rot_pitch : cos_r;
    sin_addr = job_first_r ? job_r.sin_addr : rot_wrap_r ? sin_r + job_r.rot_pitch : sin_r;
  end

  // Next row of the current job
  assign next_first = (row_r + row_cnt_t'(1) == '0);
  assign next_group = next_first || (rot_pos_r + row_idx_t'(1) == '0);

  always_comb begin
    steps = '0;
    steps[STEP_IN_EXP] = job_r.post && !job_r.in_fi32 && first_row_r;
    for (int w = 0; w < FI32_ROW_WORDS; w++) begin
      steps[STEP_IN_WORD+w] = job_r.post && (job_r.in_fi32 || w == 0);
    end
    steps[STEP_AUX_EXP]     = (job_r.cmb && first_row_r) || (job_r.rotary && group_row_r);
    steps[STEP_AUX_EXP + 1] = job_r.rotary && group_row_r;
    steps[STEP_AUX_ROW]     = job_r.cmb || job_r.rotary;
    steps[STEP_AUX_ROW + 1] = job_r.rotary;
    left = steps & ~{1'b0, done_r};

    step     = '0;
    step_any = 1'b0;
    for (int s = ROW_STEPS - 1; s >= 0; s--) begin
      if (left[s]) begin
        step     = step_t'(s);
        step_any = 1'b1;
      end
    end

    // Kind of the picked step and the row's last step, flat from the flops
    step_in   = !left[STEP_IN_EXP] && (left[STEP_AUX_EXP-1:STEP_IN_WORD] != '0);
    step_aux  = (left[STEP_AUX_ROW-1:0] == '0) && (left[ROW_STEPS-1:STEP_AUX_ROW] != '0);
    step_last = ((left & (left - ROW_STEPS'(1))) == '0);

    // The sin row is read after the cos row, so the cos row's done flag
    // selects the table without waiting for the step
    rot_addr = (done_r[STEP_AUX_ROW] ? sin_addr : cos_addr) + gaddr_t'(1) + gaddr_t'(rot_pos_r);

    step_tag       = '0;
    step_cmb       = 1'b0;
    step_addr      = '0;
    if (int'(step) == STEP_IN_EXP) begin
      step_tag.dest   = DEST_IN;
      step_tag.is_exp = 1'b1;
      step_addr       = in_next;
    end else if (int'(step) < STEP_AUX_EXP) begin
      step_tag.dest  = DEST_IN;
      step_tag.index = TAG_IDX_W'(row_r);
      step_addr      = in_next;
    end else if (int'(step) < STEP_AUX_ROW) begin
      step_tag.dest   = DEST_AUX;
      step_tag.is_exp = 1'b1;
      step_tag.sel    = (int'(step) == STEP_AUX_EXP + 1);
      step_cmb        = job_r.cmb && !step_tag.sel;
      step_addr       = step_tag.sel ? sin_addr : (job_r.cmb ? cmb_next : cos_addr);
    end else begin
      step_tag.dest  = DEST_AUX;
      step_tag.sel   = (int'(step) == STEP_AUX_ROW + 1);
      step_tag.index = TAG_IDX_W'(job_r.cmb ? row_idx_t'(row_r) : rot_pos_r);
      step_cmb       = job_r.cmb;
      step_addr      = job_r.cmb ? cmb_next : rot_addr;
    end

    step_ok = row_active_r && step_any &&
              (!step_in || in_reserved_r < IN_CNT_W'(IN_FIFO_DEPTH)) &&
              (!step_aux || aux_reserved_r < AUX_CNT_W'(AUX_FIFO_DEPTH));
    row_done = row_load && step_last;
  end

  // The next job is taken in the cycle of the last row's last read, so
  // that the port does not idle for a cycle between tiles
  assign job_end = row_done && final_row_r;
  assign job_pop = job_valid && (!row_active_r || job_end);

  // The row flags are formed a cycle ahead, at the job pop or the end of
  // the row before, so that the step pick starts from flops and not from
  // compares of the row counters.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r <= 1'b0;
      done_r       <= '0;
      first_row_r  <= 1'b0;
      group_row_r  <= 1'b0;
      final_row_r  <= 1'b0;
    end else begin
      if (job_pop) begin
        row_active_r <= 1'b1;
        done_r       <= '0;
        first_row_r  <= 1'b1;
        group_row_r  <= 1'b1;
        final_row_r  <= (job_head.rows == row_cnt_t'(1));
      end else if (row_done) begin
        done_r      <= '0;
        first_row_r <= next_first;
        group_row_r <= next_group;
        final_row_r <= (row_r + row_cnt_t'(2) == job_r.rows);
        if (job_end) begin
          row_active_r <= 1'b0;
        end
      end else if (row_load) begin
        for (int s = 0; s < ROW_STEPS - 1; s++) begin
          if (step == step_t'(s)) begin
            done_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // The input and combine words of a job are read in address order, so each
  // has a pointer to its next word in place of a sum over the row count.
  // The pointers and the rotary table rows are formed a cycle late, from
  // flags of the job pop, the reads and the group end, because the step
  // decode behind those is too late for the select of their flops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_first_r <= 1'b0;
      in_read_r   <= 1'b0;
      cmb_read_r  <= 1'b0;
      rot_wrap_r  <= 1'b0;
    end else begin
      job_first_r <= job_pop;
      in_read_r   <= row_load && (step_tag.dest == DEST_IN);
      cmb_read_r  <= row_load && step_cmb;
      rot_wrap_r  <= row_done && (rot_pos_r == row_idx_t'(BLOCK - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    in_addr_r  <= in_next;
    cmb_addr_r <= cmb_next;
    cos_r      <= cos_addr;
    sin_r      <= sin_addr;
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) begin
      job_r     <= job_head;
      row_r     <= '0;
      rot_pos_r <= job_head.rot_row;
    end else if (row_done) begin
      row_r     <= row_r + row_cnt_t'(1);
      rot_pos_r <= rot_pos_r + row_idx_t'(1);
    end
  end

  // ==========================================================================
  // Read request
  // ==========================================================================
  // Header and row reads share the port round robin, so that the vector
  // words of the next tile arrive while the rows of this one still flow.
  logic    req_valid_r;
  gaddr_t  req_addr_r;
  logic    req_free;
  flight_t flight_r;
  logic    flight_ok;
  logic    pick_row;
  logic    last_row_r;
  logic    load;
  rd_tag_t load_tag;
  logic    tag_ready;
  logic    tag_valid;
  logic [FLIGHT_W-1:0] tag_count;

  assign req_free  = !req_valid_r || i_rd_ready;
  assign flight_ok = flight_r < flight_t'(RD_FLIGHT);
  assign pick_row  = step_ok && (hdr_mask_r == '0 || !last_row_r);
  assign load      = req_free && flight_ok && ((hdr_mask_r != '0) || step_ok);
  assign hdr_load  = load && !pick_row;
  assign row_load  = load && pick_row;

  always_comb begin
    load_tag       = '0;
    load_tag.dest  = DEST_HDR;
    load_tag.sel   = hdr_slot_r;
    load_tag.index = TAG_IDX_W'(hdr_index);
    if (pick_row) begin
      load_tag = step_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      last_row_r  <= 1'b0;
      flight_r    <= '0;
    end else begin
      if (req_free) begin
        req_valid_r <= load;
      end
      if (load) begin
        last_row_r <= pick_row;
      end
      flight_r <= flight_r + flight_t'(load) - flight_t'(i_rd_rsp.valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      req_addr_r <= pick_row ? step_addr : hdr_addr;
    end
  end

  assign o_rd_req = '{valid: req_valid_r, addr: req_addr_r};

  cpr_fifo #(
    .WIDTH($bits(rd_tag_t)),
    .DEPTH(RD_FLIGHT)
  ) u_tags (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(load),
    .o_push_ready(tag_ready),
    .i_push_data (load_tag),
    .o_pop_valid (tag_valid),
    .i_pop_ready (i_rd_rsp.valid),
    .o_pop_data  (rsp_tag),
    .o_count     (tag_count)
  );

  // ==========================================================================
  // Responses
  // ==========================================================================
  word_t   in_exp_r;
  word_t   aux_exp_r[AUX_TABLES];
  logic    in_push;
  logic    aux_push;
  stream_t in_entry;
  stream_t aux_entry;

  assign rsp_hdr  = i_rd_rsp.valid && rsp_tag.dest == DEST_HDR;
  assign in_push  = i_rd_rsp.valid && rsp_tag.dest == DEST_IN && !rsp_tag.is_exp;
  assign aux_push = i_rd_rsp.valid && rsp_tag.dest == DEST_AUX && !rsp_tag.is_exp;

  always_ff @(posedge i_clk) begin
    if (i_rd_rsp.valid && rsp_tag.is_exp) begin
      if (rsp_tag.dest == DEST_IN) begin
        in_exp_r <= i_rd_rsp.data;
      end else begin
        aux_exp_r[rsp_tag.sel] <= i_rd_rsp.data;
      end
    end
  end

  assign in_entry  = '{exp: in_exp_r[rsp_tag.index[BLOCK_W-1:0]*EXP_W+:EXP_W],
                       word: i_rd_rsp.data};
  assign aux_entry = '{exp: aux_exp_r[rsp_tag.sel][rsp_tag.index[BLOCK_W-1:0]*EXP_W+:EXP_W],
                       word: i_rd_rsp.data};

  cpr_ppa_stream #(
    .WIDTH($bits(stream_t)),
    .DEPTH(IN_FIFO_DEPTH),
    .POP  (IN_BEAT_WORDS)
  ) u_in (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (1'b0),
    .i_push     (in_push),
    .i_push_data(in_entry),
    .i_pop_count(i_in_pop),
    .o_head     (o_in_head),
    .o_count    (o_in_count)
  );

  cpr_ppa_stream #(
    .WIDTH($bits(stream_t)),
    .DEPTH(AUX_FIFO_DEPTH),
    .POP  (AUX_TABLES)
  ) u_aux (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (1'b0),
    .i_push     (aux_push),
    .i_push_data(aux_entry),
    .i_pop_count(i_aux_pop),
    .o_head     (o_aux_head),
    .o_count    (o_aux_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_reserved_r  <= '0;
      aux_reserved_r <= '0;
    end else begin
      in_reserved_r  <= in_reserved_r + IN_CNT_W'(row_load && step_in) - IN_CNT_W'(i_in_pop);
      aux_reserved_r <= aux_reserved_r + AUX_CNT_W'(row_load && step_aux) -
                        AUX_CNT_W'(i_aux_pop);
    end
  end

  assign o_busy = walk_busy || (rec_count_r != '0) || row_active_r || job_valid ||
                  req_valid_r || (flight_r != '0) || (in_reserved_r != '0) ||
                  (aux_reserved_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> tag_ready);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp.valid |-> tag_valid);

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && !i_rd_ready |=> o_rd_req.valid && $stable(o_rd_req.addr));

  a_rec_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_pop |-> o_rec_valid);

  a_rec_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid == ((rec_count_r != '0) && slot_issued_r[rd_slot_r] &&
                    (slot_pend_r[rd_slot_r] == '0)));

  a_rd_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_rd_ready, i_rd_rsp.valid}));

  a_job_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_count <= JOB_CNT_W'(JOB_DEPTH) &&
                   tag_count <= FLIGHT_W'(RD_FLIGHT));

endmodule
