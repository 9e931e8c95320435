// ============================================================================
// cpr_acc.sv  FI32 accumulator with two tile buffers
// ============================================================================
module cpr_acc
  import cpr_pkg::*;
  import cpr_core_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  mac_row_t                i_row,
  output logic     [ACC_BUFS-1:0] o_row_free,
  output logic     [ACC_BUFS-1:0] o_buf_done,

  output acc_drain_t o_drain,
  input  logic       i_drain_ready,

  // Partial-sum preload
  input  acc_load_t  i_load,
  output logic       o_load_ready,
  output logic       o_load_here,
  output logic       o_load_row,
  output gb_rd_req_t o_rd_req,
  input  logic       i_rd_ready,
  input  gb_rd_rsp_t i_rd_rsp,

  output logic o_busy
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // Lane stages S1 to S6. The row is read in the cycle it enters and written
  // from S6, so a second update of the row may enter one cycle later.
  localparam int unsigned LANE_STAGES = 6;
  localparam int unsigned ROW_W = BLOCK * FI32_W;
  localparam int unsigned BEAT_W = DRAIN_LANES * FI32_W;
  localparam int unsigned READ_LANES = FI32_PER_WORD;
  localparam int unsigned READ_COPIES = BLOCK / READ_LANES;

  if (ACC_RMW_LATENCY != LANE_STAGES + 1) begin : g_latency_check
    $error("ACC_RMW_LATENCY must equal the lane stages plus one");
  end

  typedef logic [DRAIN_BEAT_W-1:0] beat_idx_t;

  typedef struct packed {
    logic     buf_sel;
    row_idx_t row;
    logic     tile_end;
    logic     close;
  } stage_t;

  // ==========================================================================
  // Lane control pipeline
  // ==========================================================================
  logic     [LANE_STAGES:1] stage_valid_r;
  stage_t                   stage_r       [1:LANE_STAGES];
  stage_t                   write_stage;
  logic                     use_running_r;
  logic     [    BLOCK-1:0] force_mask_r;
  logic                     tile_end;
  row_cnt_t                 entry_rows;
  // The lanes read only the init fields of the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  tile_desc_t               entry_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     entry_reads;
  logic     [    BLOCK-1:0] causal_mask;
  // The buffer select of the lanes' read data drives every bit of the row,
  // so it is held in one copy for each group of lanes. The copies are
  // equal, so they carry keep to stop synthesis from joining them.
  (* keep *) logic [READ_COPIES-1:0] read_buf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LANE_STAGES-1:1], i_row.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r[1] <= '{
      buf_sel: i_row.buf_sel,
      row: i_row.row,
      tile_end: tile_end,
      close: i_row.close
    };
    read_buf_r    <= {READ_COPIES{i_row.buf_sel}};
    use_running_r <= entry_reads;
    force_mask_r  <= causal_mask;
    for (int s = 2; s <= LANE_STAGES; s++) begin
      stage_r[s] <= stage_r[s-1];
    end
  end

  assign write_stage = stage_r[LANE_STAGES];

  // ==========================================================================
  // Tile descriptors
  // ==========================================================================
  // The drain keeps its own copy, because the next tile of a buffer may
  // start while the buffer is still draining.
  tile_desc_t desc_r       [ACC_BUFS];
  tile_desc_t drain_desc_r [ACC_BUFS];
  logic       tile_written;

  assign entry_desc = i_row.desc_valid ? i_row.desc : desc_r[i_row.buf_sel];
  assign entry_rows = entry_desc.rows;
  assign tile_end   = i_row.last && (row_cnt_t'(i_row.row) + row_cnt_t'(1) == entry_rows);

  always_ff @(posedge i_clk) begin
    if (i_row.valid && i_row.desc_valid) begin
      desc_r[i_row.buf_sel] <= i_row.desc;
    end
  end

  // A close on the final row ends the command with this tile
  always_ff @(posedge i_clk) begin
    if (tile_written) begin
      drain_desc_r[write_stage.buf_sel] <= desc_r[write_stage.buf_sel];
      if (write_stage.close) begin
        drain_desc_r[write_stage.buf_sel].last_tile <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Accumulator init
  // ==========================================================================
  // A later K step and the first K step of a preload tile read the running
  // row. The first K step of a causal tile forces the mask code into the
  // lanes above its diagonal instead. Those lanes lie beyond one bound
  // (row + diag, or row - diag with IN0 stationary), so the late row input
  // feeds one sum instead of a subtraction for every lane.
  logic signed [DIAG_W:0] row_ext;
  logic signed [DIAG_W:0] lane_ext;
  logic signed [DIAG_W:0] diag_ext;
  logic signed [DIAG_W:0] mask_bound;

  assign entry_reads = !i_row.first || entry_desc.preload;

  always_comb begin
    row_ext    = {{(DIAG_W + 1 - BLOCK_W) {1'b0}}, i_row.row};
    diag_ext   = {entry_desc.diag[DIAG_W-1], entry_desc.diag};
    mask_bound = entry_desc.in0_stat ? row_ext - diag_ext : row_ext + diag_ext;
    for (int j = 0; j < BLOCK; j++) begin
      lane_ext = {{(DIAG_W + 1 - BLOCK_W) {1'b0}}, row_idx_t'(j)};
      causal_mask[j] = i_row.first && entry_desc.causal &&
          (entry_desc.in0_stat ? lane_ext < mask_bound : lane_ext > mask_bound);
    end
  end

  // ==========================================================================
  // Tile buffers
  // ==========================================================================
  localparam int unsigned BUF_SEL_W = $clog2(ACC_BUFS);

  logic                    rmw_re;
  logic                    drain_re;
  logic                    drain_buf;
  row_idx_t                drain_row;
  logic     [ACC_BUFS-1:0] buf_re;
  row_idx_t [ACC_BUFS-1:0] buf_raddr;
  logic     [ACC_BUFS-1:0] buf_we;
  logic     [   ROW_W-1:0] buf_rdata    [ACC_BUFS];
  logic     [   ROW_W-1:0] wr_data;
  logic     [ACC_BUFS-1:0] lane_we;
  logic                    load_wr_valid;
  logic                    load_wr_buf;
  row_idx_t                load_wr_row;
  logic     [   ROW_W-1:0] load_wr_data;

  // Gated with reset so that no RAM access takes place before the control
  // state is known
  assign rmw_re = i_rst_n && i_row.valid && entry_reads;

  // The drain read is formed from registers alone, and a beat that the PPA
  // does not take waits in the skid, so the late drain ready never reaches
  // the macro pins.
  for (genvar b = 0; b < ACC_BUFS; b++) begin : g_buf
    logic rmw_here;
    logic drain_here;

    assign rmw_here     = rmw_re && (i_row.buf_sel == BUF_SEL_W'(b));
    assign drain_here   = drain_re && (drain_buf == BUF_SEL_W'(b));
    assign buf_re[b]    = rmw_here || drain_here;
    assign buf_raddr[b] = drain_here ? drain_row : i_row.row;
    // The lanes have the write port, and the preload waits for a free cycle
    assign lane_we[b]   = stage_valid_r[LANE_STAGES] && (write_stage.buf_sel == BUF_SEL_W'(b));
    assign buf_we[b]    = i_rst_n && (lane_we[b] || (load_wr_valid && load_wr_buf == BUF_SEL_W'(b)));

    cpr_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(BLOCK)
    ) u_ram (
      .i_clk  (i_clk),
      .i_re   (buf_re[b]),
      .i_raddr(buf_raddr[b]),
      .o_rdata(buf_rdata[b]),
      .i_we   (buf_we[b]),
      .i_waddr(lane_we[b] ? write_stage.row : load_wr_row),
      .i_wdata(lane_we[b] ? wr_data : load_wr_data)
    );
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // A preload row that the loader passes replaces the RAM read data
  logic [BLOCK-1:0] load_pass;

  for (genvar j = 0; j < BLOCK; j++) begin : g_lane
    fi32_t result;
    fi32_t running;

    assign running = load_pass[j] ? load_wr_data[j*FI32_W+:FI32_W] :
                                    buf_rdata[read_buf_r[j/READ_LANES]][j*FI32_W+:FI32_W];

    cpr_acc_lane u_lane (
      .i_clk        (i_clk),
      .i_dot        (i_row.dot[j]),
      .i_exp        (i_row.exp[j]),
      .i_use_running(use_running_r),
      .i_force_mask (force_mask_r[j]),
      .i_running    (running),
      .o_result     (result)
    );

    assign wr_data[j*FI32_W+:FI32_W] = result;
  end

  // ==========================================================================
  // Preload
  // ==========================================================================
  logic load_busy;

  cpr_acc_load u_load (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load      (i_load),
    .o_load_ready(o_load_ready),
    .o_load_here (o_load_here),
    .o_load_row  (o_load_row),
    .o_rd_req    (o_rd_req),
    .i_rd_ready  (i_rd_ready),
    .i_rd_rsp    (i_rd_rsp),
    .i_lane_write(lane_we),
    .o_wr_valid  (load_wr_valid),
    .o_wr_buf    (load_wr_buf),
    .o_wr_row    (load_wr_row),
    .o_wr_data   (load_wr_data),
    .i_pass_valid(i_row.valid && i_row.first && entry_desc.preload),
    .i_pass_buf  (i_row.buf_sel),
    .i_pass_row  (i_row.row),
    .o_pass      (load_pass),
    .o_busy      (load_busy)
  );

  assign o_busy = load_busy;

  // ==========================================================================
  // Finished tiles
  // ==========================================================================
  // A tile joins the drain queue when its final row is written. Rows take
  // their final update in order, so every row of the tile is in the RAM by
  // then, and the read port of the buffer is free from then on.
  assign tile_written = stage_valid_r[LANE_STAGES] && write_stage.tile_end;

  // Drain queue, oldest first
  typedef enum logic [1:0] {
    QUEUE_IDLE = 2'b00,
    QUEUE_POP  = 2'b01,
    QUEUE_PUSH = 2'b10,
    QUEUE_BOTH = 2'b11
  } queue_op_e;

  logic      [ACC_BUFS-1:0] queue_valid_r;
  logic      [ACC_BUFS-1:0] queue_buf_r;
  logic                     queue_pop;
  queue_op_e                queue_op;

  assign queue_op = queue_op_e'({tile_written, queue_pop});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
    end else begin
      case (queue_op)
        QUEUE_PUSH: begin
          if (queue_valid_r[0]) begin
            queue_valid_r[1] <= 1'b1;
          end else begin
            queue_valid_r[0] <= 1'b1;
          end
        end
        QUEUE_POP: begin
          queue_valid_r <= {1'b0, queue_valid_r[1]};
        end
        QUEUE_BOTH: begin
          queue_valid_r <= {1'b0, 1'b1};
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (queue_op)
      QUEUE_PUSH: begin
        if (queue_valid_r[0]) begin
          queue_buf_r[1] <= write_stage.buf_sel;
        end else begin
          queue_buf_r[0] <= write_stage.buf_sel;
        end
      end
      QUEUE_POP: begin
        queue_buf_r[0] <= queue_buf_r[1];
      end
      QUEUE_BOTH: begin
        queue_buf_r[0] <= queue_valid_r[1] ? queue_buf_r[1] : write_stage.buf_sel;
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Drain read issue
  // ==========================================================================
  // The RAM beat is the beat on the read port in this cycle. While the skid
  // is full as well, the RAM beat is read again, because the RAM keeps its
  // read data for one cycle only. An idle issue pointer starts on the queue
  // head in the cycle it appears. An active pointer stays on the buffer of
  // the last issue, which ram_buf_r holds, so the pointer keeps no buffer of
  // its own.
  row_idx_t  last_row       [ACC_BUFS];
  logic      issue_active_r;
  row_idx_t  issue_row_r;
  beat_idx_t issue_beat_r;
  logic      cur_active;
  logic      cur_buf;
  row_idx_t  cur_row;
  beat_idx_t cur_beat;
  logic      issue_last;
  logic      issue;
  logic      reread;

  logic      ram_valid_r;
  logic      ram_buf_r;
  row_idx_t  ram_row_r;
  beat_idx_t ram_beat_r;
  logic      ram_last_r;
  logic      skid_valid_r;

  assign last_row[0] = row_idx_t'(drain_desc_r[0].rows - row_cnt_t'(1));
  assign last_row[1] = row_idx_t'(drain_desc_r[1].rows - row_cnt_t'(1));
  assign cur_active  = issue_active_r || queue_valid_r[0];
  assign cur_buf     = issue_active_r ? ram_buf_r : queue_buf_r[0];
  assign cur_row     = issue_active_r ? issue_row_r : '0;
  assign cur_beat    = issue_active_r ? issue_beat_r : '0;

  assign reread      = skid_valid_r && ram_valid_r;
  assign issue       = cur_active && !reread;
  assign issue_last  = (cur_row == last_row[cur_buf]) && (cur_beat == beat_idx_t'(DRAIN_BEATS - 1));
  assign queue_pop   = issue && !issue_active_r;

  assign drain_re    = i_rst_n && (reread || issue);
  assign drain_buf   = reread ? ram_buf_r : cur_buf;
  assign drain_row   = reread ? ram_row_r : cur_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_active_r <= 1'b0;
    end else if (issue) begin
      issue_active_r <= !issue_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      if (cur_beat == beat_idx_t'(DRAIN_BEATS - 1)) begin
        issue_beat_r <= '0;
        issue_row_r  <= cur_row + row_idx_t'(1);
      end else begin
        issue_beat_r <= cur_beat + beat_idx_t'(1);
        issue_row_r  <= cur_row;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_valid_r <= 1'b0;
    end else begin
      ram_valid_r <= reread || issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      ram_buf_r  <= cur_buf;
      ram_row_r  <= cur_row;
      ram_beat_r <= cur_beat;
      ram_last_r <= issue_last;
    end
  end

  // ==========================================================================
  // Drain skid
  // ==========================================================================
  // The skid takes the RAM beat whenever it is empty, and only its valid
  // flag depends on the ready. o_drain shows the skid while it is valid.
  logic       [ ROW_W-1:0] ram_row_data;
  logic       [BEAT_W-1:0] ram_data;
  logic                    skid_load;
  logic       [BEAT_W-1:0] skid_data_r;
  logic                    skid_buf_r;
  row_idx_t                skid_row_r;
  beat_idx_t               skid_beat_r;
  logic                    skid_last_r;

  logic                    out_valid;
  logic                    out_buf;
  row_idx_t                out_row;
  beat_idx_t               out_beat;
  logic                    out_last;
  logic       [BEAT_W-1:0] out_data;
  tile_desc_t              out_desc;

  assign ram_row_data = buf_rdata[ram_buf_r];

  if (DRAIN_BEATS > 1) begin : g_beat_select
    assign ram_data = ram_row_data[ram_beat_r*BEAT_W+:BEAT_W];
  end else begin : g_beat_whole
    assign ram_data = ram_row_data;
  end

  assign skid_load = !skid_valid_r && ram_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
    end else begin
      skid_valid_r <= out_valid && !i_drain_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_load) begin
      skid_data_r <= ram_data;
      skid_buf_r  <= ram_buf_r;
      skid_row_r  <= ram_row_r;
      skid_beat_r <= ram_beat_r;
      skid_last_r <= ram_last_r;
    end
  end

  // Drain beat
  assign out_valid = skid_valid_r || ram_valid_r;
  assign out_buf   = skid_valid_r ? skid_buf_r : ram_buf_r;
  assign out_row   = skid_valid_r ? skid_row_r : ram_row_r;
  assign out_beat  = skid_valid_r ? skid_beat_r : ram_beat_r;
  assign out_last  = skid_valid_r ? skid_last_r : ram_last_r;
  assign out_data  = skid_valid_r ? skid_data_r : ram_data;
  assign out_desc  = drain_desc_r[out_buf];

  // Lanes at and above desc.lanes drain as zero
  always_comb begin
    o_drain       = '0;
    o_drain.valid = out_valid;
    o_drain.row   = out_row;
    o_drain.beat  = out_beat;
    o_drain.last  = out_last;
    o_drain.desc  = out_desc;
    for (int j = 0; j < DRAIN_LANES; j++) begin
      if ((BLOCK_W + 1)'(out_beat) * (BLOCK_W + 1)'(DRAIN_LANES) + (BLOCK_W + 1)'(j) <
          out_desc.lanes) begin
        o_drain.value[j] = out_data[j*FI32_W+:FI32_W];
      end
    end
  end

  // ==========================================================================
  // Buffer release
  // ==========================================================================
  // A row is free once its last beat is taken, because until then a beat of
  // the row may be read again while the skid is full. Both pulses are
  // registered, and the MPA counts them against the first K step of the next
  // tile of the buffer.
  logic drain_take;
  logic row_taken;
  logic drain_end;

  assign drain_take = out_valid && i_drain_ready;
  assign row_taken  = drain_take && (out_beat == beat_idx_t'(DRAIN_BEATS - 1));
  assign drain_end  = drain_take && out_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_free <= '0;
      o_buf_done <= '0;
    end else begin
      o_row_free <= {row_taken && out_buf, row_taken && !out_buf};
      o_buf_done <= {drain_end && out_buf, drain_end && !out_buf};
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Shadow state of the checks below, not part of the design
  logic     [ ACC_BUFS-1:0] pending_r;
  row_cnt_t                 drained_rows_r[ACC_BUFS];
  row_cnt_t                 final_rows_r  [ACC_BUFS];
  logic     [  BLOCK_W+1:0] drained_r;
  logic     [LANE_STAGES:1] last_pipe_r;
  logic                     final_write;
  row_idx_t                 skid_next_row;
  beat_idx_t                skid_next_beat;

  assign final_write = stage_valid_r[LANE_STAGES] && last_pipe_r[LANE_STAGES];

  always_ff @(posedge i_clk) begin
    last_pipe_r <= {last_pipe_r[LANE_STAGES-1:1], i_row.last};
  end

  // Beat that follows the skid beat in its tile
  always_comb begin
    if (skid_beat_r == beat_idx_t'(DRAIN_BEATS - 1)) begin
      skid_next_row  = skid_row_r + row_idx_t'(1);
      skid_next_beat = '0;
    end else begin
      skid_next_row  = skid_row_r;
      skid_next_beat = skid_beat_r + beat_idx_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      drained_r <= '0;
      for (int b = 0; b < ACC_BUFS; b++) begin
        drained_rows_r[b] <= '0;
        final_rows_r[b]   <= '0;
      end
    end else begin
      for (int b = 0; b < ACC_BUFS; b++) begin
        if (i_row.valid && tile_end && i_row.buf_sel == BUF_SEL_W'(b)) begin
          pending_r[b]      <= 1'b1;
          drained_rows_r[b] <= '0;
        end else begin
          if (drain_end && out_buf == BUF_SEL_W'(b)) begin
            pending_r[b] <= 1'b0;
          end
          if (row_taken && out_buf == BUF_SEL_W'(b)) begin
            drained_rows_r[b] <= drained_rows_r[b] + row_cnt_t'(1);
          end
        end
        if (tile_written && write_stage.buf_sel == BUF_SEL_W'(b)) begin
          final_rows_r[b] <= '0;
        end else if (final_write && write_stage.buf_sel == BUF_SEL_W'(b)) begin
          final_rows_r[b] <= final_rows_r[b] + row_cnt_t'(1);
        end
      end
      if (drain_take) begin
        drained_r <= out_last ? '0 : drained_r + (BLOCK_W + 2)'(1);
      end
    end
  end
`endif

  // Row input
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_row.valid));

  a_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row.valid |-> !$isunknown(
    {i_row.buf_sel, i_row.row, i_row.first, i_row.last, i_row.desc_valid}
  ));

  a_desc_with_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row.desc_valid |-> i_row.valid);

  a_desc_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row.valid && i_row.desc_valid |->
      i_row.desc.rows != '0 && i_row.desc.rows <= row_cnt_t'(BLOCK) &&
      i_row.desc.lanes != '0 && i_row.desc.lanes <= row_cnt_t'(BLOCK));

  a_row_in_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row.valid |-> row_cnt_t'(i_row.row) <
      (i_row.desc_valid ? i_row.desc.rows : desc_r[i_row.buf_sel].rows));

  // A row may be updated again only after its previous update is written
  for (genvar s = 1; s <= LANE_STAGES; s++) begin : g_revisit
    a_revisit_distance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid |-> !(stage_valid_r[s] && stage_r[s].buf_sel == i_row.buf_sel &&
                        stage_r[s].row == i_row.row));
  end

`ifndef SYNTHESIS
  // While a buffer holds a finished tile, the next tile may only write
  // rows with its first K step, and only rows already drained
  a_first_write_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row.valid && pending_r[i_row.buf_sel] |->
      i_row.first && row_cnt_t'(i_row.row) < drained_rows_r[i_row.buf_sel]);

  a_final_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    final_write |-> row_cnt_t'(write_stage.row) == final_rows_r[write_stage.buf_sel]);

  a_drain_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_taken |-> row_cnt_t'(out_row) == drained_rows_r[out_buf] && pending_r[out_buf]);

  a_drain_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_end |->
      drained_r + (BLOCK_W + 2)'(1) == (BLOCK_W + 2)'(out_desc.rows) * (BLOCK_W + 2)'(DRAIN_BEATS));

  // The drain reads only rows of a finished tile that are not yet free
  a_drain_read_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_re |-> pending_r[drain_buf] && row_cnt_t'(drain_row) >= drained_rows_r[drain_buf]);

  // The RAM beat is the one right after the skid beat, so no issue passes
  // the skid and no beat is lost or repeated
  a_skid_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r && ram_valid_r |->
      (skid_last_r ? ram_row_r == '0 && ram_beat_r == '0 :
                     ram_buf_r == skid_buf_r && ram_row_r == skid_next_row &&
                     ram_beat_r == skid_next_beat));
`endif

  // A passed row is the first K step of a preload tile
  a_pass_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_pass[0] |-> stage_valid_r[1] && use_running_r && force_mask_r == '0);

  a_read_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_valid_r[1] |-> read_buf_r == {READ_COPIES{stage_r[1].buf_sel}});

  // Buffers and drain
  a_read_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(drain_re && rmw_re && drain_buf == i_row.buf_sel));

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(tile_written && !queue_pop && &queue_valid_r));

  a_close_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row.valid && i_row.close |-> i_row.last);

  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid_r[1] |-> queue_valid_r[0]);

  // Drain skid
  a_skid_from_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !skid_valid_r && !ram_valid_r |=> !skid_valid_r);

  a_reread_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reread |=> ram_valid_r && $stable(ram_data));

  a_drain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain.valid && !i_drain_ready |=> o_drain.valid && $stable(
    o_drain
  ));

  a_drain_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain.valid |-> !$isunknown(o_drain));

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_drain_ready));

  a_buf_done_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&o_buf_done));

  a_done_with_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_buf_done & ~o_row_free) == '0);

endmodule
