// ============================================================================
// cpr_acc_load.sv  Partial-sum preload into an accumulator buffer
// ============================================================================
module cpr_acc_load
  import cpr_pkg::*;
  import cpr_core_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Preload job and written rows
  input  acc_load_t i_load,
  output logic      o_load_row,

  // gbuf read port
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp,

  // Buffer row writes, which wait while the lanes write the same buffer
  input  logic       [            1:0] i_lane_write,
  output logic                         o_wr_valid,
  output logic                         o_wr_buf,
  output row_idx_t                     o_wr_row,
  output logic       [BLOCK*FI32_W-1:0] o_wr_data,

  output logic o_busy
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // Two rows of words are held, so that one row can wait for its drain or
  // for the write port while the next one arrives.
  localparam int unsigned ROW_WORDS = FI32_ROW_WORDS;
  localparam int unsigned SLOTS = 2 * ROW_WORDS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(BLOCK * ROW_WORDS + 1);
  localparam int unsigned ROW_SHIFT = $clog2(ROW_WORDS);

  typedef logic [COUNT_W-1:0] count_t;

  if (ROW_WORDS != 4) begin : g_row_words_check
    $error("cpr_acc_load expects four words to an FI32 row");
  end

  // ==========================================================================
  // Job
  // ==========================================================================
  logic     active_r;
  logic     buf_r;
  gaddr_t   base_r;
  count_t   words_r;
  row_cnt_t rows_r;
  count_t   req_cnt_r;
  count_t   rcv_cnt_r;
  row_cnt_t wr_row_r;
  logic     write;
  logic     job_end;

  assign job_end = write && (wr_row_r + row_cnt_t'(1) == rows_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_load.start) begin
      active_r <= 1'b1;
    end else if (job_end) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load.start) begin
      buf_r   <= i_load.buf_sel;
      base_r  <= i_load.addr;
      rows_r  <= i_load.rows;
      words_r <= count_t'(i_load.rows) << ROW_SHIFT;
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================
  // A request stays on the port until taken. Words not yet written to the
  // buffer, requested or held, never exceed the two rows of slots.
  logic   req_valid_r;
  gaddr_t req_addr_r;
  logic   port_free;
  logic   req_next;
  count_t written_words;

  assign written_words = count_t'(wr_row_r) << ROW_SHIFT;
  assign port_free     = !req_valid_r || i_rd_ready;
  assign req_next      = active_r && port_free && (req_cnt_r != words_r) &&
                         (req_cnt_r - written_words < count_t'(SLOTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_next) begin
      req_valid_r <= 1'b1;
    end else if (i_rd_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load.start) begin
      req_cnt_r <= '0;
    end else if (req_next) begin
      req_cnt_r <= req_cnt_r + count_t'(1);
    end
    if (req_next) begin
      req_addr_r <= base_r + gaddr_t'(req_cnt_r);
    end
  end

  assign o_rd_req.valid = req_valid_r;
  assign o_rd_req.addr  = req_addr_r;

  // ==========================================================================
  // Word slots
  // ==========================================================================
  word_t slot_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (i_rd_rsp.valid) begin
      slot_r[SLOT_W'(rcv_cnt_r)] <= i_rd_rsp.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load.start) begin
      rcv_cnt_r <= '0;
    end else if (i_rd_rsp.valid) begin
      rcv_cnt_r <= rcv_cnt_r + count_t'(1);
    end
  end

  // ==========================================================================
  // Row writes
  // ==========================================================================
  // Row r goes in once its words are here, the drain of the buffer's
  // previous tile has freed it, and the lanes leave the write port free.
  logic row_here;

  assign row_here = (rcv_cnt_r >= written_words + count_t'(ROW_WORDS));
  assign write = active_r && row_here && (wr_row_r < i_load.free_rows) && !i_lane_write[buf_r];

  always_ff @(posedge i_clk) begin
    if (i_load.start) begin
      wr_row_r <= '0;
    end else if (write) begin
      wr_row_r <= wr_row_r + row_cnt_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_load_row <= 1'b0;
    end else begin
      o_load_row <= write;
    end
  end

  always_comb begin
    for (int w = 0; w < ROW_WORDS; w++) begin
      o_wr_data[w*WORD_W+:WORD_W] = slot_r[{wr_row_r[0], 2'(w)}];
    end
  end

  assign o_wr_valid = write;
  assign o_wr_buf   = buf_r;
  assign o_wr_row   = row_idx_t'(wr_row_r);
  assign o_busy     = active_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load.start |-> !active_r);

  a_start_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load.start |-> i_load.rows != '0 && i_load.rows <= row_cnt_t'(BLOCK));

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp.valid |-> active_r && rcv_cnt_r < req_cnt_r);

  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> req_cnt_r - written_words <= count_t'(SLOTS) && rcv_cnt_r <= req_cnt_r);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && !i_rd_ready |=> o_rd_req.valid && $stable(
    o_rd_req.addr
  ));

  a_no_lane_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> !i_lane_write[o_wr_buf]);

endmodule
