// ============================================================================
// tb_acc.sv  Accumulator and post-processing unit testbench
// ============================================================================
module tb_acc;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_ppa_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned VEC_WORDS = 1 << 18;
  localparam int unsigned MAX_TILES = 256;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned ROW_WORDS = BLOCK / 4;
`ifdef CPR_REDUCED
  localparam string DEFAULT_VECTORS = "dv/tests/cases/acc/acc_b8.hex";
`else
  localparam string DEFAULT_VECTORS = "dv/tests/cases/acc/acc_b32.hex";
`endif

  typedef struct packed {
    gaddr_t addr;
    word_t  data;
  } write_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic             clk;
  logic             rst_n;
  mac_row_t         row;
  logic       [1:0] row_free;
  logic       [1:0] buf_done;
  acc_drain_t       acc_drain;
  logic             acc_ready;
  acc_drain_t       ppa_drain;
  logic             ppa_ready;
  gb_wr_req_t       wr_req;
  logic             wr_ready;
  logic             wr_done;
  gb_rd_req_t       rd_req;
  gb_rd_rsp_t       rd_rsp;
  tag_event_t       release_event;
  tag_event_t       complete_event;
  logic             ppa_busy;
  logic             gate_r;
  acc_load_t        load;
  logic             load_ready;
  logic             load_here;
  logic             load_row;
  gb_rd_req_t       load_rd_req;
  logic             load_rd_ready;
  gb_rd_rsp_t       load_rd_rsp;
  logic             load_busy;
  logic             cmd_valid;
  ppa_cmd_t         cmd_data;
  logic             cmd_ready;
  ppa_cmd_t         cmd_queue       [$];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  cpr_acc u_acc (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_row        (row),
    .o_row_free   (row_free),
    .o_buf_done   (buf_done),
    .o_drain      (acc_drain),
    .i_drain_ready(acc_ready),
    .i_load       (load),
    .o_load_ready (load_ready),
    .o_load_here  (load_here),
    .o_load_row   (load_row),
    .o_rd_req     (load_rd_req),
    .i_rd_ready   (load_rd_ready),
    .i_rd_rsp     (load_rd_rsp),
    .o_busy       (load_busy)
  );

  // The commands here use no function, so the table engine is left out
  logic  [cpr_lut_pkg::LUT_GROUPS-1:0] lut_req_valid;
  func_e                               lut_req_func;
  fi32_t [cpr_lut_pkg::LUT_LANES-1:0]  lut_req_value;
  logic                                lut_want;
  logic                                lut_full;
  logic                                lut_post;
  logic                                load_valid;
  logic                                load_first;
  func_e                               load_func;
  word_t                               load_data;
  logic                                lut_busy;
  logic                                lut_stall;

  cpr_ppa u_ppa (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_cmd_valid  (cmd_valid),
    .i_cmd        (cmd_data),
    .o_cmd_ready  (cmd_ready),
    .i_abort      (1'b0),
    .i_drain      (ppa_drain),
    .o_drain_ready(ppa_ready),
    .o_wr_req     (wr_req),
    .i_wr_ready   (wr_ready),
    .i_wr_done    (wr_done),
    .o_rd_req     (rd_req),
    .i_rd_ready   (1'b1),
    .i_rd_rsp     (rd_rsp),
    .o_lut_req_valid(lut_req_valid),
    .i_lut_req_ready('1),
    .o_lut_req_func (lut_req_func),
    .o_lut_req_value(lut_req_value),
    .i_lut_rsp_valid('0),
    .i_lut_rsp_value('0),
    .i_lut_alone    (1'b1),
    .i_lut_block    (1'b0),
    .o_lut_want     (lut_want),
    .o_lut_full     (lut_full),
    .o_lut_post     (lut_post),
    .o_load_valid   (load_valid),
    .o_load_first   (load_first),
    .o_load_func    (load_func),
    .o_load_data    (load_data),
    .o_release    (release_event),
    .o_complete   (complete_event),
    .o_busy       (ppa_busy),
    .o_lut_busy   (lut_busy),
    .o_lut_stall  (lut_stall)
  );

  a_no_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req_valid == '0 && !load_valid);

  assign rd_rsp = '0;

  // The PPA takes a TMATMUL command for each tile, one tile of rows by
  // lanes at the tile's output address, so that its tile walker matches
  // the drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (!cmd_valid || cmd_ready) begin
      cmd_valid <= cmd_queue.size() != 0;
      if (cmd_queue.size() != 0) begin
        cmd_data <= cmd_queue.pop_front();
      end
    end
  end

  function automatic ppa_cmd_t tile_command(int t);
    cmd_mm_t c;
    c               = '0;
    c.opcode        = OP_TMATMUL;
    c.m             = 13'(t_rows[t]);
    c.k             = 8'd1;
    c.out_fmt       = t_fmt[t];
    c.out_masked    = t_masked[t];
    c.seg[0].n      = 13'(t_lanes[t]);
    c.seg[0].out_base = 16'(t_addr[t]);
    return '{tag: t_tag[t], cmd: c};
  endfunction

  // Random stalls between ACC and PPA. The gate stays open while the PPA
  // holds off a beat that it has seen, so the PPA sees a legal handshake.
  always_comb begin
    ppa_drain       = acc_drain;
    ppa_drain.valid = acc_drain.valid && gate_r;
    acc_ready       = ppa_ready && gate_r;
  end

  // ==========================================================================
  // Vectors
  // ==========================================================================
  logic     [31:0] vec             [VEC_WORDS];
  int              num_tiles;
  int              t_rows          [MAX_TILES];
  int              t_lanes         [MAX_TILES];
  int              t_k             [MAX_TILES];
  out_fmt_e        t_fmt           [MAX_TILES];
  logic            t_masked        [MAX_TILES];
  logic            t_last          [MAX_TILES];
  logic            t_close         [MAX_TILES];
  tag_t            t_tag           [MAX_TILES];
  logic            t_rate          [MAX_TILES];
  int              t_init          [MAX_TILES];
  logic            t_in0_stat      [MAX_TILES];
  int              t_diag          [MAX_TILES];
  int              t_psum          [MAX_TILES];
  int              t_stim          [MAX_TILES];
  int              t_fi32          [MAX_TILES];
  int              t_exps          [MAX_TILES];
  int              t_elems         [MAX_TILES];
  gaddr_t          t_addr          [MAX_TILES];
  int              t_writes_through[MAX_TILES];

  // Plusargs: +vectors=FILE, +seed=N, and +rate_check, which fails the run
  // when a rate tile waits for free rows
  task automatic load_vectors();
    string path;
    int    pos;
    if (!$value$plusargs("vectors=%s", path)) begin
      path = DEFAULT_VECTORS;
    end
    for (int i = 0; i < VEC_WORDS; i++) begin
      vec[i] = 'x;
    end
    $readmemh(path, vec);
    if ($isunknown(vec[0]) || vec[0] != 32'(BLOCK)) begin
      $fatal(1, "tb_acc: %s is missing or not built for BLOCK %0d", path, BLOCK);
    end
    num_tiles = int'(vec[1]);
    if (num_tiles < 1 || num_tiles > MAX_TILES) begin
      $fatal(1, "tb_acc: bad tile count %0d in %s", num_tiles, path);
    end
    pos = 2;
    for (int t = 0; t < num_tiles; t++) begin
      t_rows[t]   = int'(vec[pos][31:24]);
      t_lanes[t]  = int'(vec[pos][23:16]);
      t_k[t]      = int'(vec[pos][15:8]);
      t_fmt[t]    = out_fmt_e'(vec[pos][7:6]);
      t_masked[t] = vec[pos][5];
      t_last[t]   = vec[pos][4];
      t_tag[t]    = tag_t'(vec[pos][3:0]);
      t_rate[t]   = vec[pos+1][0];
      t_init[t]   = int'(vec[pos+1][2:1]);
      t_in0_stat[t] = vec[pos+1][3];
      t_diag[t]   = int'(signed'(vec[pos+1][15:8]));
      t_stim[t]   = pos + 2;
      t_psum[t]   = t_stim[t] + t_k[t] * t_rows[t] * BLOCK;
      t_fi32[t]   = t_psum[t] + ((t_init[t] == 2) ? t_rows[t] * BLOCK : 0);
      t_exps[t]   = t_fi32[t] + t_rows[t] * BLOCK;
      t_elems[t]  = t_exps[t] + ROW_WORDS;
      pos         = t_elems[t] + t_rows[t] * ROW_WORDS;
    end
    if (pos > VEC_WORDS || $isunknown(vec[pos-1])) begin
      $fatal(1, "tb_acc: %s is truncated", path);
    end
    $display("tb_acc: %0d tiles from %s", num_tiles, path);
  endtask

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  int     errors;
  int     values_checked;
  int     writes_checked;
  int     events_checked;
  int     tiles_drained;
  int     resets;
  logic   t_drained        [MAX_TILES];
  int     writes_done;
  int     rate_wait_cycles;
  logic   rate_check;
  int     cycle;
  logic   random_mode;
  int     free_rows        [        2];
  int     drain_tiles      [        $];
  write_t expect_writes    [        $];
  int     expect_events    [        $];
  int     done_times       [        $];

  task automatic report(string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR tb_acc cycle %0d: %s", cycle, text);
    end
    // A run that has gone wrong stops here rather than at the watchdog
    if (errors >= MAX_REPORTS) begin
      $fatal(1, "FAIL tb_acc: stopped after %0d errors at cycle %0d", errors, cycle);
    end
  endtask

  // Tile numbers index arrays of MAX_TILES entries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t row_word(int t, int r);
    word_t word;
    for (int i = 0; i < ROW_WORDS; i++) begin
      word[i*32+:32] = vec[t_elems[t]+r*ROW_WORDS+i];
    end
    return word;
  endfunction

  function automatic word_t exp_word(int t);
    word_t word;
    for (int i = 0; i < ROW_WORDS; i++) begin
      word[i*32+:32] = vec[t_exps[t]+i];
    end
    return word;
  endfunction

  function automatic word_t fi32_word(int t, int r, int w);
    word_t word;
    for (int i = 0; i < FI32_PER_WORD; i++) begin
      word[i*32+:32] = vec[t_fi32[t]+r*BLOCK+w*FI32_PER_WORD+i];
    end
    return word;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Writes of one tile, in the order the PPA issues them
  function automatic int queue_writes(int t);
    int count;
    count = 0;
    case (t_fmt[t])
      OUT_MXINT8: begin
        for (int r = 0; r < t_rows[t]; r++) begin
          expect_writes.push_back('{addr: t_addr[t] + gaddr_t'(1 + r), data: row_word(t, r)});
        end
        expect_writes.push_back('{addr: t_addr[t], data: exp_word(t)});
        count = t_rows[t] + 1;
      end
      OUT_FI32: begin
        for (int r = 0; r < t_rows[t]; r++) begin
          for (int w = 0; w < FI32_ROW_WORDS; w++) begin
            expect_writes.push_back('{addr: t_addr[t] + gaddr_t'(r * FI32_ROW_WORDS + w),
                                    data: fi32_word(t, r, w)});
          end
        end
        count = t_rows[t] * FI32_ROW_WORDS;
      end
      default: begin
      end
    endcase
    return count;
  endfunction

  // ==========================================================================
  // Row driver
  // ==========================================================================
  int     drive_cycle;
  int     open_tiles;
  int     closes_driven;
  int     last_entry    [2][BLOCK];
  gaddr_t next_addr;
  int     writes_total;
  logic   next_buf;

  task automatic idle_cycle();
    row.valid      <= 1'b0;
    row.desc_valid <= 1'b0;
    @(posedge clk);
    drive_cycle++;
  endtask

  task automatic driver_init();
    next_addr    = gaddr_t'($urandom_range(0, 255));
    writes_total = 0;
    next_buf     = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < BLOCK; r++) begin
        last_entry[b][r] = -1000;
      end
    end
  endtask

  task automatic run_tiles(int first, int last);
    // Buffers alternate as in the MPA for the rate tiles and are picked at
    // random after them. Preload jobs are queued in tile order, each behind
    // the last row of the tile before it in its buffer.
    for (int t = first; t < last; t++) begin
      t_buf[t] = t_rate[t] ? next_buf : 1'($urandom_range(0, 1));
      next_buf = !t_buf[t];
      t_final_driven[t] = 1'b0;
      t_load_started[t] = 1'b0;
      loaded_rows[t] = 0;
      here_rows[t] = 0;
      prev_same[t] = -1;
      for (int u = first; u < t; u++) begin
        if (t_buf[u] == t_buf[t]) begin
          prev_same[t] = u;
        end
      end
      if (t_init[t] == 2) begin
        t_psum_addr[t] = gaddr_t'($urandom_range(0, GBUF_WORDS - 1));
        load_queue.push_back(t);
      end
    end
    for (int t = first; t < last; t++) begin
      logic       b;
      tile_desc_t desc;
      int         waits;

      waits = 0;
      // Rate tiles run first and alone, without random stalls
      if (!t_rate[t] && !random_mode) begin
        while (drain_tiles.size() != 0 || expect_writes.size() != 0 ||
               expect_events.size() != 0) begin
          idle_cycle();
        end
        random_mode = 1'b1;
      end

      // The first K step enters a buffer row by row behind its drain, or
      // for a preload tile behind the whole drain, the rows of the jobs
      // before its own and the received words of each row
      b = t_buf[t];
      // Every other non-last tile of the random part is closed by the rows
      // of its last K step
      t_close[t] = 1'b0;
      if (random_mode && !t_last[t]) begin
        t_close[t] = open_tiles[0];
        open_tiles++;
      end
      closes_driven += int'(t_close[t]);

      t_addr[t] = next_addr;
      next_addr = next_addr + gaddr_t'(t_rows[t] * FI32_ROW_WORDS + 1) +
                  gaddr_t'(random_mode ? $urandom_range(0, 40) : 0);
      t_drained[t] = 1'b0;
      writes_total += queue_writes(t);
      t_writes_through[t] = writes_total;
      drain_tiles.push_back(t);
      cmd_queue.push_back(tile_command(t));
      if (t_last[t] || t_close[t]) begin
        expect_events.push_back(t);
      end

      desc = '{
        tag: t_tag[t],
        last_tile: t_last[t],
        fmt: t_fmt[t],
        masked: t_masked[t],
        out_addr: t_addr[t],
        rows: row_cnt_t'(t_rows[t]),
        lanes: row_cnt_t'(t_lanes[t]),
        in0_stat: t_in0_stat[t],
        causal: (t_init[t] == 1),
        diag: diag_t'(t_diag[t]),
        preload: (t_init[t] == 2),
        default: '0
      };

      for (int k = 0; k < t_k[t]; k++) begin
        for (int r = 0; r < t_rows[t]; r++) begin
          if (random_mode && $urandom_range(0, 99) < 10) begin
            repeat ($urandom_range(1, 3)) idle_cycle();
          end
          while (drive_cycle < last_entry[b][r] + int'(ACC_RMW_LATENCY) ||
                 (k == 0 && t_init[t] != 2 &&
                  (r == t_rows[t] - 1 ? free_rows[b] != BLOCK : r >= free_rows[b])) ||
                 (k == 0 && t_init[t] == 2 &&
                  (free_rows[b] != BLOCK || !t_load_started[t] || here_rows[t] <= r ||
                   (write_jobs.size() != 0 && write_jobs[0] < t)))) begin
            if (t_rate[t]) begin
              rate_wait_cycles++;
              waits++;
            end
            idle_cycle();
          end

          row.valid      <= 1'b1;
          row.buf_sel    <= b;
          row.row        <= row_idx_t'(r);
          row.first      <= (k == 0);
          row.last       <= (k == t_k[t] - 1);
          row.close      <= (k == t_k[t] - 1) && t_close[t];
          row.desc_valid <= (k == 0 && r == 0);
          row.desc       <= desc;
          for (int j = 0; j < BLOCK; j++) begin
            logic [30:0] word;
            word = 31'(vec[t_stim[t]+(k*t_rows[t]+r)*BLOCK+j]);
            row.exp[j] <= dot_exp_t'(word[30:21]);
            row.dot[j] <= dot_t'(signed'(word[20:0]));
          end
          last_entry[b][r] = drive_cycle;
          if (k == t_k[t] - 1 && r == t_rows[t] - 1) begin
            free_rows[b] = 0;
            t_final_driven[t] = 1'b1;
          end
          @(posedge clk);
          drive_cycle++;
        end
      end
      if (t_rate[t] && waits != 0) begin
        $display("tb_acc: rate tile %0d waited %0d cycles for free rows", t, waits);
      end
    end
    idle_cycle();
  endtask

  // ==========================================================================
  // Preload jobs and the read port
  // ==========================================================================
  // A job starts when the loader is ready and the tile before it in its
  // buffer has had its last row driven. Rows are reported in job order. The
  // read port takes requests at random and returns them in order after one
  // to six cycles.
  typedef struct {
    word_t data;
    int    due;
  } read_t;

  logic   t_buf         [MAX_TILES];
  logic   t_final_driven[MAX_TILES];
  logic   t_load_started[MAX_TILES];
  int     loaded_rows   [MAX_TILES];
  int     here_rows     [MAX_TILES];
  int     prev_same     [MAX_TILES];
  gaddr_t t_psum_addr   [MAX_TILES];
  int     load_queue    [$];
  int     write_jobs    [$];
  int     here_jobs     [$];
  int     read_jobs     [$];
  int     read_words_left;
  int     load_rows_total;
  int     pass_rows_total;
  read_t  read_queue    [$];
  int     last_due;

  function automatic word_t psum_word(int t, int w);
    word_t word;
    int    r;
    r = w / FI32_ROW_WORDS;
    for (int i = 0; i < FI32_PER_WORD; i++) begin
      word[i*32+:32] = vec[t_psum[t]+r*BLOCK+(w%FI32_ROW_WORDS)*FI32_PER_WORD+i];
    end
    return word;
  endfunction

  initial begin
    load = '0;
    forever begin
      @(posedge clk);
      load.start <= 1'b0;
      if (rst_n) begin
        // Words arrive in job order, ahead of the rows taken
        if (load_here) begin
          if (here_jobs.size() == 0) begin
            report("preload row received without a job");
          end else begin
            here_rows[here_jobs[0]]++;
            if (here_rows[here_jobs[0]] == t_rows[here_jobs[0]]) begin
              void'(here_jobs.pop_front());
            end
          end
        end
        if (load_row) begin
          if (write_jobs.size() == 0) begin
            report("preload row written without a job");
          end else begin
            loaded_rows[write_jobs[0]]++;
            load_rows_total++;
            if (loaded_rows[write_jobs[0]] == t_rows[write_jobs[0]]) begin
              void'(write_jobs.pop_front());
            end
          end
        end
        if (load_queue.size() != 0 && load_ready && !load.start) begin
          int p;
          p = load_queue[0];
          if (prev_same[p] < 0 || t_final_driven[prev_same[p]]) begin
            void'(load_queue.pop_front());
            write_jobs.push_back(p);
            here_jobs.push_back(p);
            read_jobs.push_back(p);
            t_load_started[p] = 1'b1;
            load.start   <= 1'b1;
            load.buf_sel <= t_buf[p];
            load.addr    <= t_psum_addr[p];
            load.rows    <= row_cnt_t'(t_rows[p]);
          end
        end
        load.free_rows[0] <= row_cnt_t'(free_rows[0]);
        load.free_rows[1] <= row_cnt_t'(free_rows[1]);
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        load_rd_ready <= 1'b0;
        load_rd_rsp   <= '0;
      end else begin
        if (load_rd_req.valid && load_rd_ready) begin
          int    due;
          word_t data;
          due = cycle + int'($urandom_range(1, 6));
          if (due <= last_due) begin
            due = last_due + 1;
          end
          last_due = due;
          data = 'x;
          if (read_jobs.size() == 0) begin
            report("preload read without a job");
          end else begin
            if (read_words_left == 0) begin
              read_words_left = t_rows[read_jobs[0]] * FI32_ROW_WORDS;
            end
            data = psum_word(read_jobs[0],
                             int'(gaddr_t'(load_rd_req.addr - t_psum_addr[read_jobs[0]])));
            read_words_left--;
            if (read_words_left == 0) begin
              void'(read_jobs.pop_front());
            end
          end
          read_queue.push_back('{data: data, due: due});
        end
        load_rd_rsp.valid <= 1'b0;
        if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
          read_t head;
          head = read_queue.pop_front();
          load_rd_rsp.valid <= 1'b1;
          load_rd_rsp.data  <= head.data;
        end
        load_rd_ready <= random_mode ? ($urandom_range(0, 99) < 80) : 1'b1;
      end
    end
  end

  // ==========================================================================
  // Buffer release
  // ==========================================================================
  initial begin
    forever begin
      @(posedge clk);
      for (int b = 0; b < 2; b++) begin
        if (rst_n && row_free[b]) begin
          if (free_rows[b] >= BLOCK) begin
            report($sformatf("row of buffer %0d freed while the buffer is free", b));
          end
          free_rows[b]++;
        end
        if (rst_n && buf_done[b]) begin
          if (!row_free[b]) begin
            report($sformatf("buffer %0d released without its last row", b));
          end
          free_rows[b] = BLOCK;
        end
      end
    end
  end

  // ==========================================================================
  // Drain monitor
  // ==========================================================================
  int drain_row;
  int drain_beat;
  int drain_first_cycle;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && acc_drain.valid && acc_ready) begin
        if (drain_tiles.size() == 0) begin
          report("drain beat without a finished tile");
        end else begin
          int t;
          t = drain_tiles[0];
          if (drain_row == 0 && drain_beat == 0) begin
            drain_first_cycle = cycle;
          end
          if (int'(acc_drain.row) != drain_row || int'(acc_drain.beat) != drain_beat) begin
            report($sformatf(
                   "tile %0d drained row %0d beat %0d, expected row %0d beat %0d",
                   t,
                   acc_drain.row,
                   acc_drain.beat,
                   drain_row,
                   drain_beat
                   ));
          end
          if (acc_drain.desc.out_addr != t_addr[t] || acc_drain.desc.tag != t_tag[t] ||
              acc_drain.desc.last_tile != (t_last[t] || t_close[t]) ||
              acc_drain.desc.fmt != t_fmt[t] || int'(acc_drain.desc.rows) != t_rows[t] ||
              int'(acc_drain.desc.lanes) != t_lanes[t]) begin
            report($sformatf("tile %0d drained with a wrong descriptor", t));
          end
          for (int j = 0; j < DRAIN_LANES; j++) begin
            logic [31:0] want;
            int          lane;
            lane = drain_beat * DRAIN_LANES + j;
            want = vec[t_fi32[t]+drain_row*BLOCK+lane];
            values_checked++;
            if (acc_drain.value[j] !== want) begin
              report($sformatf(
                     "tile %0d row %0d lane %0d: FI32 %08h, expected %08h",
                     t,
                     drain_row,
                     lane,
                     acc_drain.value[j],
                     want
                     ));
            end
          end
          if (drain_beat == int'(DRAIN_BEATS) - 1) begin
            drain_beat = 0;
            drain_row++;
          end else begin
            drain_beat++;
          end
          if (acc_drain.last != (drain_row == t_rows[t] && drain_beat == 0)) begin
            report($sformatf("tile %0d last flag wrong at row %0d", t, acc_drain.row));
          end
          if (acc_drain.last) begin
            if (t_rate[t]) begin
              $display("tb_acc: rate tile %0d (%s) drained %0d beats in %0d cycles", t,
                       t_fmt[t].name(), t_rows[t] * DRAIN_BEATS, cycle - drain_first_cycle + 1);
              if (t_fmt[t] == OUT_MXINT8 &&
                  cycle - drain_first_cycle + 1 != t_rows[t] * int'(DRAIN_BEATS)) begin
                report($sformatf("rate tile %0d drain had bubbles", t));
              end
            end
            void'(drain_tiles.pop_front());
            tiles_drained++;
            t_drained[t] = 1'b1;
            drain_row    = 0;
            drain_beat   = 0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // gbuf write model
  // ==========================================================================
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        wr_ready <= 1'b0;
        wr_done  <= 1'b0;
        gate_r   <= 1'b1;
      end else begin
        if (wr_req.valid && wr_ready) begin
          write_t want;
          int     latency;
          if (expect_writes.size() == 0) begin
            report($sformatf("unexpected write to %0h", wr_req.addr));
          end else begin
            want = expect_writes.pop_front();
            writes_checked++;
            if (wr_req.addr != want.addr || wr_req.data !== want.data) begin
              report($sformatf(
                     "write to %0h data %0h, expected %0h data %0h",
                     wr_req.addr,
                     wr_req.data,
                     want.addr,
                     want.data
                     ));
            end
          end
          latency = random_mode ? int'($urandom_range(1, 8)) : 3;
          if (done_times.size() != 0 && done_times[$] >= cycle + latency) begin
            done_times.push_back(done_times[$] + 1);
          end else begin
            done_times.push_back(cycle + latency);
          end
        end

        wr_done <= 1'b0;
        if (done_times.size() != 0 && done_times[0] <= cycle + 1) begin
          void'(done_times.pop_front());
          wr_done <= 1'b1;
          writes_done++;
        end

        wr_ready <= random_mode ? ($urandom_range(0, 99) < 70) : 1'b1;
        if (ppa_drain.valid && !ppa_ready) begin
          gate_r <= 1'b1;
        end else begin
          gate_r <= random_mode ? ($urandom_range(0, 99) < 85) : 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Tag events
  // ==========================================================================
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (rd_req != '0) begin
          report("PPA read request while no stage reads");
        end
        if (release_event != complete_event) begin
          report("release and completion differ");
        end
        if (release_event.valid) begin
          if (expect_events.size() == 0) begin
            report($sformatf("unexpected event for tag %0d", release_event.tag));
          end else begin
            int t;
            t = expect_events.pop_front();
            events_checked++;
            if (release_event.tag != t_tag[t]) begin
              report($sformatf(
                     "event tag %0d, expected %0d (tile %0d)", release_event.tag, t_tag[t], t));
            end
            if (writes_done < t_writes_through[t]) begin
              report($sformatf("event of tile %0d before its writes were done", t));
            end
            if (!t_drained[t]) begin
              report($sformatf("event of tile %0d before its drain ended", t));
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_acc: watchdog expired after %0d cycles", WATCHDOG);
  end

  // A run with an error may wait for events that never come, so it ends a
  // while after its first error rather than at the watchdog
  initial begin : error_stop
    wait (errors != 0);
    repeat (10_000) @(posedge clk);
    $fatal(1, "FAIL tb_acc: %0d errors, stopped 10000 cycles after the first", errors);
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // Preload rows passed to the lanes, read from inside the ACC because no
  // port shows them
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && u_acc.load_pass) begin
        pass_rows_total++;
      end
    end
  end

  task automatic apply_reset();
    $display("tb_acc: reset at cycle %0d with %0d tiles to drain and %0d writes to come", cycle,
             drain_tiles.size(), expect_writes.size());
    rst_n          <= 1'b0;
    row.valid      <= 1'b0;
    row.desc_valid <= 1'b0;
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      if (acc_drain.valid || ppa_ready || wr_req.valid || release_event.valid ||
          complete_event.valid || buf_done != '0 || row_free != '0) begin
        report("a port offers or accepts a transfer during reset");
      end
    end
    drain_tiles.delete();
    cmd_queue.delete();
    load_queue.delete();
    read_queue.delete();
    write_jobs.delete();
    here_jobs.delete();
    read_jobs.delete();
    read_words_left = 0;
    expect_writes.delete();
    expect_events.delete();
    done_times.delete();
    drain_row = 0;
    drain_beat = 0;
    writes_done = 0;
    free_rows[0] = BLOCK;
    free_rows[1] = BLOCK;
    driver_init();
    resets++;
    rst_n <= 1'b1;
  endtask

  initial begin : main
    int seed;
    int split;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rate_check        = $test$plusargs("rate_check");
    errors            = 0;
    values_checked    = 0;
    writes_checked    = 0;
    events_checked    = 0;
    tiles_drained     = 0;
    resets            = 0;
    writes_done       = 0;
    rate_wait_cycles  = 0;
    drain_row         = 0;
    drain_beat        = 0;
    drain_first_cycle = 0;
    drive_cycle       = 0;
    open_tiles        = 0;
    closes_driven     = 0;
    random_mode       = 1'b0;
    free_rows[0]      = BLOCK;
    free_rows[1]      = BLOCK;
    row               = '0;
    load_rows_total   = 0;
    pass_rows_total   = 0;
    read_words_left   = 0;
    last_due          = 0;
    rst_n             = 1'b0;
    load_vectors();

    driver_init();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Rows start in the first cycle after reset. Reset is applied again
    // with a few tiles in flight, and those tiles are then run again.
    split = 0;
    while (split < num_tiles && t_rate[split]) begin
      split++;
    end
    split = split + (num_tiles - split) / 2;
    run_tiles(0, split);
    while (drain_tiles.size() != 0 || expect_writes.size() != 0 || expect_events.size() != 0) begin
      @(posedge clk);
    end
    fork
      run_tiles(split, (split + 3 < num_tiles) ? split + 3 : num_tiles);
      repeat ($urandom_range(30, 150)) @(posedge clk);
    join_any
    disable fork;
    apply_reset();
    run_tiles(split, num_tiles);

    while (drain_tiles.size() != 0 || expect_writes.size() != 0 || done_times.size() != 0 ||
           expect_events.size() != 0 || ppa_busy) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    for (int t = 0; t < num_tiles; t++) begin
      if (!t_drained[t]) begin
        report($sformatf("tile %0d was not drained", t));
      end
    end
    if (resets != 1) begin
      report("the reset under traffic did not take place");
    end
    // The row driver counts the registered pulses, as the MPA does
    $display("tb_acc: rate tiles waited %0d cycles in all for free rows", rate_wait_cycles);
    if (rate_check && rate_wait_cycles != 0) begin
      report("rate tiles at K = 2 were not hidden behind the drain");
    end
    $display("tb_acc: %0d tiles closed by their rows, %0d rows preloaded, %0d of them passed",
             closes_driven, load_rows_total, pass_rows_total);
    if (load_rows_total == 0) begin
      report("no row was preloaded");
    end
    if (pass_rows_total == 0) begin
      report("no preload row was passed to the lanes");
    end
    if (values_checked == 0 || writes_checked == 0 || events_checked == 0 || closes_driven == 0) begin
      report("nothing was checked");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL tb_acc: %0d errors (%0d values, %0d writes, %0d events checked)", errors,
             values_checked, writes_checked, events_checked);
    end
    $display(
      "PASS tb_acc BLOCK %0d: %0d tiles, %0d FI32 values, %0d writes, %0d events, %0d cycles, %0d reset in traffic",
      BLOCK, num_tiles, values_checked, writes_checked, events_checked, cycle, resets);
    $finish;
  end

endmodule
