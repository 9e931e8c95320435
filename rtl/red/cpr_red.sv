// ============================================================================
// cpr_red.sv  Reduction unit shared by the cores (REDUCE)
// ============================================================================
module cpr_red
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_red_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Commands of every core
  input  logic        [NUM_CORES-1:0] i_cmd_valid,
  input  core_issue_t [NUM_CORES-1:0] i_cmd,
  output logic        [NUM_CORES-1:0] o_cmd_ready,
  input  logic                        i_abort,

  // PPA read ports of the cores
  output gb_rd_req_t                 o_rd_req,
  input  logic       [NUM_CORES-1:0] i_rd_ready,
  input  gb_rd_rsp_t [NUM_CORES-1:0] i_rd_rsp,

  // PPA write ports of the cores
  output gb_wr_req_t                 o_wr_req,
  input  logic       [NUM_CORES-1:0] i_wr_ready,
  input  logic       [NUM_CORES-1:0] i_wr_done,

  // Tag events, per core
  output tag_event_t [NUM_CORES-1:0] o_release,
  output tag_event_t [NUM_CORES-1:0] o_complete,

  output logic [NUM_CORES-1:0] o_busy,
  output logic                 o_stall
);

  // Words between read issue and candidate intake. A credit comes back
  // twelve cycles after its read is issued when nothing waits, so twelve
  // entries keep one word a cycle and eleven do not (unit rate case).
  localparam int unsigned CAND_DEPTH = 12;
  localparam int unsigned CREDIT_W   = $clog2(CAND_DEPTH + 1);
  localparam int unsigned WR_CNT_W   = 4;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [BLOCK_W:0]    rows_t;

  // ==========================================================================
  // Command
  // ==========================================================================
  // The opcode, the core and the reserved fields are not read
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_reduce_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned SLOTS = 2 ** CORE_W;

  typedef logic [CORE_W-1:0] core_t;

  logic              active_r;
  core_t             turn;
  core_t             owner;
  tag_t              tag_r;
  reduce_e           kind_r;
  logic              fi32_r;
  logic              fp8_r;
  logic              masked_r;
  logic [KBLK_W-1:0] blocks_r;
  gaddr_t            pitch_k_r;
  gaddr_t            pitch_g_r;
  tag_event_t        event_r;
  logic              idle;
  logic              start;
  logic              done;
  logic              rd_ready;
  gb_rd_rsp_t        rd_rsp;
  logic              wr_ready;
  logic              wr_done;

  // Core ports padded to a power of two, so that a core index never passes
  // the end of an array
  logic        [SLOTS-1:0] cmd_valid;
  core_issue_t [SLOTS-1:0] cmd_in;
  logic        [SLOTS-1:0] rd_ready_in;
  gb_rd_rsp_t  [SLOTS-1:0] rd_rsp_in;
  logic        [SLOTS-1:0] wr_ready_in;
  logic        [SLOTS-1:0] wr_done_in;

  always_comb begin
    cmd_valid   = '0;
    cmd_in      = '0;
    rd_ready_in = '0;
    rd_rsp_in   = '0;
    wr_ready_in = '0;
    wr_done_in  = '0;
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      cmd_valid[c]   = i_cmd_valid[c];
      cmd_in[c]      = i_cmd[c];
      rd_ready_in[c] = i_rd_ready[c];
      rd_rsp_in[c]   = i_rd_rsp[c];
      wr_ready_in[c] = i_wr_ready[c];
      wr_done_in[c]  = i_wr_done[c];
    end
  end

  assign cmd   = cmd_reduce_t'(cmd_in[turn].cmd);
  assign idle  = !active_r && !event_r.valid;
  assign start = idle && cmd_valid[turn];

  always_comb begin
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      o_cmd_ready[c] = idle && turn == core_t'(c);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      event_r  <= '0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
      end else if (done) begin
        active_r <= 1'b0;
      end
      event_r <= '{valid: done, tag: tag_r};
    end
  end

  // The turn moves on every idle cycle, so that a ready never waits for a
  // valid, and a lone core waits at most NUM_CORES - 1 cycles. A lone core
  // always has the turn, and its build keeps no turn or owner flops, which
  // would only ever hold zero.
  if (NUM_CORES > 1) begin : g_turn
    core_t turn_r;
    core_t owner_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        turn_r  <= '0;
        owner_r <= '0;
      end else begin
        if (start) begin
          owner_r <= turn_r;
        end
        if (idle) begin
          turn_r <= (turn_r == core_t'(NUM_CORES - 1)) ? '0 : turn_r + core_t'(1);
        end
      end
    end

    assign turn  = turn_r;
    assign owner = owner_r;
  end else begin : g_lone
    assign turn  = '0;
    assign owner = '0;
  end

  // Ports of the owner
  always_comb begin
    rd_ready     = rd_ready_in[owner] && active_r;
    rd_rsp       = rd_rsp_in[owner];
    rd_rsp.valid = rd_rsp_in[owner].valid && active_r;
    wr_ready     = wr_ready_in[owner] && active_r;
    wr_done      = wr_done_in[owner] && active_r;
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      tag_r     <= cmd_in[turn].tag;
      kind_r    <= cmd.kind;
      fi32_r    <= cmd.in_fi32;
      fp8_r     <= cmd.in_fp8;
      masked_r  <= cmd.in_masked;
      blocks_r  <= KBLK_W'(cmd.blocks);
      pitch_k_r <= gaddr_t'(cmd.in_pitch_k);
      pitch_g_r <= gaddr_t'(cmd.in_pitch_g);
    end
  end

  // ==========================================================================
  // Walk over groups, blocks and words
  // ==========================================================================
  // The read side and the return side each keep a position. Reads return
  // in order, so the return side classifies every word by its own walk.
  typedef struct packed {
    logic last_word;
    logic last_block;
    logic last_group;
  } walk_end_t;

  function automatic walk_end_t walk_end(walk_t walk, logic fi32, logic [KBLK_W-1:0] blocks);
    rows_t             rows;
    logic [TILE_W-1:0] words;
    walk_end_t         ends;
    rows  = (walk.rows_left >= ROWS_W'(BLOCK)) ? rows_t'(BLOCK) : rows_t'(walk.rows_left);
    words = fi32 ? TILE_W'(rows) * TILE_W'(FI32_ROW_WORDS) : TILE_W'(rows) + TILE_W'(1);
    ends.last_word  = (walk.word == words - TILE_W'(1));
    ends.last_block = (walk.block == blocks - KBLK_W'(1));
    ends.last_group = (walk.rows_left <= ROWS_W'(BLOCK));
    return ends;
  endfunction

  // A step does not depend on the last group
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_t walk_step(walk_t walk, walk_end_t ends);
    walk_t next;
    next = walk;
    if (!ends.last_word) begin
      next.word = walk.word + TILE_W'(1);
    end else begin
      next.word = '0;
      if (!ends.last_block) begin
        next.block = walk.block + KBLK_W'(1);
      end else begin
        next.block     = '0;
        next.rows_left = walk.rows_left - ROWS_W'(BLOCK);
      end
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Reads
  // ==========================================================================
  // Every read takes a credit, which returns when its exponent word arrives
  // or its candidate is taken, so that the candidate queue never overflows.
  walk_t     rd_walk_r;
  walk_end_t rd_end;
  gaddr_t    tile_base_r;
  gaddr_t    group_base_r;
  logic      rd_done_r;
  logic      req_valid_r;
  gaddr_t    req_addr_r;
  credit_t   credit_r;
  logic      issue;
  logic      exp_back;
  logic      cand_pop;

  assign rd_end = walk_end(rd_walk_r, fi32_r, blocks_r);
  assign issue  = active_r && !rd_done_r && !i_abort && (credit_r < credit_t'(CAND_DEPTH)) &&
                  (!req_valid_r || rd_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_done_r   <= 1'b0;
      req_valid_r <= 1'b0;
      credit_r    <= '0;
    end else begin
      if (start) begin
        rd_done_r <= 1'b0;
      end else if (issue && rd_end.last_word && rd_end.last_block && rd_end.last_group) begin
        rd_done_r <= 1'b1;
      end
      if (issue) begin
        req_valid_r <= 1'b1;
      end else if (rd_ready) begin
        req_valid_r <= 1'b0;
      end
      credit_r <= credit_r + credit_t'(issue) - credit_t'(exp_back) - credit_t'(cand_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      rd_walk_r    <= '{block: '0, word: '0, rows_left: ROWS_W'(cmd.rows)};
      tile_base_r  <= gaddr_t'(cmd.in_base);
      group_base_r <= gaddr_t'(cmd.in_base);
    end else if (issue) begin
      rd_walk_r <= walk_step(rd_walk_r, rd_end);
      if (rd_end.last_word) begin
        if (rd_end.last_block) begin
          tile_base_r  <= group_base_r + pitch_g_r;
          group_base_r <= group_base_r + pitch_g_r;
        end else begin
          tile_base_r <= tile_base_r + pitch_k_r;
        end
      end
    end
    if (issue) begin
      req_addr_r <= tile_base_r + gaddr_t'(rd_walk_r.word);
    end
  end

  assign o_rd_req = '{valid: req_valid_r, addr: req_addr_r};

  // ==========================================================================
  // Returned words
  // ==========================================================================
  walk_t     rt_walk_r;
  walk_end_t rt_end;
  logic      rt_exp;
  cls_t      rt_cls;

  assign rt_end   = walk_end(rt_walk_r, fi32_r, blocks_r);
  assign rt_exp   = !fi32_r && (rt_walk_r.word == '0);
  assign exp_back = rd_rsp.valid && rt_exp;

  always_comb begin
    rt_cls.row       = fi32_r ? ROW_W'(rt_walk_r.word >> ROW_WORD_W) : ROW_W'(rt_walk_r.word - TILE_W'(1));
    rt_cls.fresh     = (rt_walk_r.block == '0) && (!fi32_r || rt_walk_r.word[ROW_WORD_W-1:0] == '0);
    rt_cls.last      = rt_end.last_block && (!fi32_r || rt_walk_r.word[ROW_WORD_W-1:0] == '1);
    rt_cls.tile_end  = rt_end.last_word;
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      rt_walk_r <= '{block: '0, word: '0, rows_left: ROWS_W'(cmd.rows)};
    end else if (rd_rsp.valid) begin
      rt_walk_r <= walk_step(rt_walk_r, rt_end);
    end
  end

  // ==========================================================================
  // Word reduction and candidate queue
  // ==========================================================================
  logic                word_valid;
  cand_t               word_cand;
  logic                word_busy;
  logic                cand_ready;
  logic                cand_valid;
  cand_t               cand_head;
  logic [CREDIT_W-1:0] cand_count;

  cpr_red_word u_word (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_kind    (kind_r),
    .i_fi32    (fi32_r),
    .i_fp8     (fp8_r),
    .i_masked  (masked_r),
    .i_valid   (rd_rsp.valid),
    .i_exp_word(rt_exp),
    .i_cls     (rt_cls),
    .i_data    (rd_rsp.data),
    .o_valid   (word_valid),
    .o_cand    (word_cand),
    .o_busy    (word_busy)
  );

  cpr_fifo #(
    .WIDTH($bits(cand_t)),
    .DEPTH(CAND_DEPTH)
  ) u_cands (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (1'b0),
    .i_push_valid(word_valid),
    .o_push_ready(cand_ready),
    .i_push_data (word_cand),
    .o_pop_valid (cand_valid),
    .i_pop_ready (cand_pop),
    .o_pop_data  (cand_head),
    .o_count     (cand_count)
  );

  // ==========================================================================
  // Contexts and vector writes
  // ==========================================================================
  logic ctx_busy;

  cpr_red_ctx u_ctx (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (start),
    .i_kind      (kind_r),
    .i_out_base  (gaddr_t'(cmd.out_base)),
    .i_abort     (i_abort),
    .i_cand_valid(cand_valid),
    .i_cand      (cand_head),
    .o_cand_pop  (cand_pop),
    .o_wr_req    (o_wr_req),
    .i_wr_ready  (wr_ready),
    .o_busy      (ctx_busy)
  );

  // ==========================================================================
  // Completion
  // ==========================================================================
  // Release and completion are one event, given once every read has
  // returned and every vector word is performed. An abort stops the reads
  // and the vector words on a whole word and drops the candidates.
  logic [WR_CNT_W-1:0] wr_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + WR_CNT_W'(o_wr_req.valid && wr_ready) - WR_CNT_W'(wr_done);
    end
  end

  assign done = active_r && !start && (rd_done_r || i_abort) && !req_valid_r &&
                credit_r == '0 && !word_busy && !ctx_busy && wr_out_r == '0 &&
                !(o_wr_req.valid);

  // A busy flag selects the gbuf ports of its core's PPA, so it is kept in a
  // flop of its own. It follows the run and its event cycle on the owner.
  logic [NUM_CORES-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_CORES); c++) begin
        busy_r[c] <= start ? (turn == core_t'(c)) : (active_r && owner == core_t'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      o_release[c] = '{valid: event_r.valid && owner == core_t'(c), tag: event_r.tag};
    end
  end

  assign o_busy = busy_r;

  assign o_complete = o_release;
  assign o_stall    = o_rd_req.valid && !rd_ready;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar c = 0; c < int'(NUM_CORES); c++) begin : g_busy_sva
    a_busy_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy[c] == ((active_r || event_r.valid) && owner == core_t'(c)));
  end

  a_cand_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_valid |-> cand_ready);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    credit_r <= credit_t'(CAND_DEPTH) && cand_count <= credit_r);

  a_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_rsp.valid |-> active_r && credit_r != '0);

  a_done_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_done |-> wr_out_r != '0);

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && !rd_ready |=> o_rd_req.valid && $stable(o_rd_req.addr));

  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_cmd_valid, i_abort, rd_ready, rd_rsp.valid, wr_ready, wr_done}));

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_busy));

endmodule
