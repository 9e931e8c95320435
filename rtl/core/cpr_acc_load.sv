// ============================================================================
// cpr_acc_load.sv  Partial-sum preload into an accumulator buffer
// ============================================================================
module cpr_acc_load
  import cpr_pkg::*;
  import cpr_core_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Preload jobs, rows received and rows taken
  input  acc_load_t i_load,
  output logic      o_load_ready,
  output logic      o_load_here,
  output logic      o_load_row,

  // gbuf read port
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp,

  // Buffer row writes, which wait while the lanes write the same buffer
  input  logic       [    ACC_BUFS-1:0] i_lane_write,
  output logic                          o_wr_valid,
  output logic                          o_wr_buf,
  output row_idx_t                      o_wr_row,
  output logic       [BLOCK*FI32_W-1:0] o_wr_data,

  // Rows passed to the lanes instead, with a pass flag for each lane
  input  logic                 i_pass_valid,
  input  logic                 i_pass_buf,
  input  row_idx_t             i_pass_row,
  output logic     [BLOCK-1:0] o_pass,

  output logic o_busy
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // Four rows of words are held. The port returns a word some five cycles
  // after its request, and the rows of a job wait for the drain of the
  // buffer, which starts some 15 cycles after the job. Four rows keep one
  // word a cycle in flight across that wait. The next job is taken while
  // the requests of the current one still go out, so that the port does
  // not idle between tiles.
  localparam int unsigned ROW_WORDS = FI32_ROW_WORDS;
  localparam int unsigned SLOT_ROWS = 4;
  localparam int unsigned SLOTS = SLOT_ROWS * ROW_WORDS;
  localparam int unsigned COUNT_W = $clog2(BLOCK * ROW_WORDS + 1);
  localparam int unsigned ROW_SHIFT = $clog2(ROW_WORDS);
  localparam int unsigned FLIGHT_W = $clog2(SLOTS + 1);
  localparam int unsigned SLOT_W = $clog2(SLOT_ROWS);
  localparam int unsigned HERE_W = $clog2(SLOT_ROWS + 1);
  localparam int unsigned PICK_LANES = FI32_PER_WORD;
  localparam int unsigned PICK_COPIES = BLOCK / PICK_LANES;
  localparam int unsigned JOBS_DEPTH = 2;
  localparam int unsigned JOBS_COUNT_W = $clog2(JOBS_DEPTH + 1);
  localparam int unsigned ROW_W = BLOCK * FI32_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_W-1:0] slot_row_t;
  typedef logic [SLOT_ROWS-1:0] slot_pick_t;
  typedef logic [HERE_W-1:0] here_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [ROW_SHIFT-1:0] row_word_t;
  typedef logic [JOBS_COUNT_W-1:0] jobs_count_t;

  typedef struct packed {
    logic     buf_sel;
    row_cnt_t rows;
  } job_t;

  if (ROW_WORDS != 4) begin : g_row_words_check
    $error("cpr_acc_load expects four words to an FI32 row");
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================
  // A request stays on the port until taken. Words requested and not yet
  // written or passed never exceed the slots. A job that starts while the
  // current one still requests waits in the next-job register. Jobs hold
  // their row counts, whose word counts would keep two flops at zero.
  logic     req_active_r;
  gaddr_t   req_base_r;
  row_cnt_t req_rows_r;
  count_t   req_cnt_r;
  logic     req_valid_r;
  gaddr_t   req_addr_r;
  flight_t  flight_r;
  logic     next_valid_r;
  gaddr_t   next_base_r;
  row_cnt_t next_rows_r;
  logic     port_free;
  logic     req_next;
  logic     req_last;
  logic     req_free;
  logic     req_take;
  logic     next_take;
  logic     write;
  logic     take;
  logic     jobs_room;

  assign port_free = !req_valid_r || i_rd_ready;
  assign req_next  = req_active_r && port_free && (flight_r < flight_t'(SLOTS));
  assign req_last  = req_next && (req_cnt_r + count_t'(1) == count_t'(req_rows_r) << ROW_SHIFT);
  assign req_free  = !req_active_r || req_last;
  assign req_take  = req_free && (next_valid_r || i_load.start);
  assign next_take = i_load.start && !(req_free && !next_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_active_r <= 1'b0;
      next_valid_r <= 1'b0;
      req_valid_r  <= 1'b0;
      flight_r     <= '0;
    end else begin
      if (req_free) begin
        req_active_r <= req_take;
      end
      if (next_take) begin
        next_valid_r <= 1'b1;
      end else if (req_free) begin
        next_valid_r <= 1'b0;
      end
      if (req_next) begin
        req_valid_r <= 1'b1;
      end else if (i_rd_ready) begin
        req_valid_r <= 1'b0;
      end
      flight_r <= flight_r + flight_t'(req_next) - (take ? flight_t'(ROW_WORDS) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_take) begin
      next_base_r  <= i_load.addr;
      next_rows_r  <= i_load.rows;
    end
    if (req_take) begin
      req_base_r  <= next_valid_r ? next_base_r : i_load.addr;
      req_rows_r  <= next_valid_r ? next_rows_r : i_load.rows;
      req_cnt_r   <= '0;
    end else if (req_next) begin
      req_cnt_r <= req_cnt_r + count_t'(1);
    end
    if (req_next) begin
      req_addr_r <= req_base_r + gaddr_t'(req_cnt_r);
    end
  end

  assign o_load_ready   = !next_valid_r && jobs_room;
  assign o_rd_req.valid = req_valid_r;
  assign o_rd_req.addr  = req_addr_r;

  // ==========================================================================
  // Word slots
  // ==========================================================================
  // Words arrive in request order, so rows fill the slot rows in turn
  // across jobs. The slot row to write or pass is held one-hot, in one copy
  // for each group of lanes. The copies are equal, so they carry keep to
  // stop synthesis from joining them back into one register.
  word_t           slot_r     [SLOT_ROWS] [ROW_WORDS];
  slot_row_t       rcv_row_r;
  row_word_t       rcv_word_r;
  here_t           rows_here_r;
  logic            row_done;
  (* keep *) slot_pick_t [PICK_COPIES-1:0] slot_pick_r;

  function automatic slot_row_t next_slot(slot_row_t slot);
    return (slot == slot_row_t'(SLOT_ROWS - 1)) ? '0 : slot + slot_row_t'(1);
  endfunction

  assign row_done = i_rd_rsp.valid && (rcv_word_r == row_word_t'(ROW_WORDS - 1));

  always_ff @(posedge i_clk) begin
    if (i_rd_rsp.valid) begin
      slot_r[rcv_row_r][rcv_word_r] <= i_rd_rsp.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcv_row_r   <= '0;
      rcv_word_r  <= '0;
      slot_pick_r <= {PICK_COPIES{slot_pick_t'(1)}};
      rows_here_r <= '0;
    end else begin
      if (i_rd_rsp.valid) begin
        rcv_word_r <= rcv_word_r + row_word_t'(1);
      end
      if (row_done) begin
        rcv_row_r <= next_slot(rcv_row_r);
      end
      if (take) begin
        for (int c = 0; c < PICK_COPIES; c++) begin
          slot_pick_r[c] <= {slot_pick_r[c][SLOT_ROWS-2:0], slot_pick_r[c][SLOT_ROWS-1]};
        end
      end
      rows_here_r <= rows_here_r + here_t'(row_done) - here_t'(take);
    end
  end

  // ==========================================================================
  // Row writes
  // ==========================================================================
  // Row r of the oldest job goes in once its words are here, the drain of
  // the buffer's previous tile has freed it, and the lanes leave the write
  // port free. Once the tile's own first K step holds the write port, its
  // remaining rows are passed to the lanes instead: a row that enters the
  // ACC while it is the next row of its job takes the words from the slot
  // in the cycle after, and is not written.
  logic       jobs_push;
  logic       jobs_push_ready;
  logic       jobs_pop;
  logic       job_valid;
  job_t       job;
  row_cnt_t   wr_row_r;
  jobs_count_t jobs_count;
  row_cnt_t   head_row;
  logic       pass;
  logic       pass_r;
  // Copies of pass_r for the lane groups, kept as the slot select is
  (* keep *) logic [PICK_COPIES-1:0] pass_copy_r;

  assign jobs_push = i_load.start;
  assign jobs_pop  = take && (wr_row_r + row_cnt_t'(1) == job.rows);
  assign jobs_room = (jobs_count < jobs_count_t'(JOBS_DEPTH));

  cpr_fifo #(
    .WIDTH($bits(job_t)),
    .DEPTH(JOBS_DEPTH)
  ) u_jobs (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(jobs_push),
    .o_push_ready(jobs_push_ready),
    .i_push_data ({i_load.buf_sel, i_load.rows}),
    .o_pop_valid (job_valid),
    .i_pop_ready (jobs_pop),
    .o_pop_data  (job),
    .o_count     (jobs_count)
  );

  // A passed row leaves the slots one cycle after its request, so a request
  // in that cycle is for the row behind it
  assign head_row = wr_row_r + row_cnt_t'(pass_r);
  assign pass     = i_pass_valid && job_valid && (job.buf_sel == i_pass_buf) &&
                    (head_row == row_cnt_t'(i_pass_row));

  assign write = job_valid && (rows_here_r != '0) && (wr_row_r < i_load.free_rows[job.buf_sel]) &&
                 !i_lane_write[job.buf_sel] && !pass && !pass_r;
  assign take  = write || pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_row_r    <= '0;
      pass_r      <= 1'b0;
      pass_copy_r <= '0;
      o_load_row  <= 1'b0;
      o_load_here <= 1'b0;
    end else begin
      pass_r      <= pass;
      pass_copy_r <= {PICK_COPIES{pass}};
      o_load_row  <= take;
      o_load_here <= row_done;
      if (jobs_pop) begin
        wr_row_r <= '0;
      end else if (take) begin
        wr_row_r <= wr_row_r + row_cnt_t'(1);
      end
    end
  end

  // Row select, an AND-OR of the slot rows for each lane
  logic [ROW_W-1:0] slot_row [SLOT_ROWS];

  always_comb begin
    for (int s = 0; s < SLOT_ROWS; s++) begin
      for (int w = 0; w < ROW_WORDS; w++) begin
        slot_row[s][w*WORD_W+:WORD_W] = slot_r[s][w];
      end
    end
    o_wr_data = '0;
    for (int j = 0; j < BLOCK; j++) begin
      for (int s = 0; s < SLOT_ROWS; s++) begin
        o_wr_data[j*FI32_W+:FI32_W] = o_wr_data[j*FI32_W+:FI32_W] |
            (slot_row[s][j*FI32_W+:FI32_W] & {FI32_W{slot_pick_r[j/PICK_LANES][s]}});
      end
    end
  end

  always_comb begin
    for (int j = 0; j < BLOCK; j++) begin
      o_pass[j] = pass_copy_r[j/PICK_LANES];
    end
  end

  assign o_wr_valid = write;
  assign o_wr_buf   = job.buf_sel;
  assign o_wr_row   = row_idx_t'(wr_row_r);
  assign o_busy     = req_active_r || next_valid_r || job_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load.start |-> o_load_ready);

  a_start_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load.start |-> i_load.rows != '0 && i_load.rows <= row_cnt_t'(BLOCK));

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp.valid |-> job_valid && flight_r != '0);

  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= flight_t'(SLOTS));

  a_rows_here_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(take && rows_here_r == '0) && !(row_done && !take && rows_here_r == here_t'(SLOT_ROWS)));

  // The MPA issues a passed row only once its words are here
  a_pass_here :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass |-> rows_here_r > here_t'(pass_r));

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jobs_push |-> jobs_push_ready);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && !i_rd_ready |=> o_rd_req.valid && $stable(
    o_rd_req.addr
  ));

  a_slot_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(slot_pick_r[0]));

  a_copies_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_pick_r == {PICK_COPIES{slot_pick_r[0]}} && pass_copy_r == {PICK_COPIES{pass_r}});

  a_no_lane_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> !i_lane_write[o_wr_buf]);

endmodule
