// ============================================================================
// tb_tmu.sv  Unit testbench of the tensor unit on the gbuf
// ============================================================================

// Model code computes in int and updates its state with blocking assignments
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_tmu;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import tmu_ref_pkg::*;

  // verilog_format: off
  localparam longint unsigned CYCLE_LIMIT = 3000000;
  localparam int WORK_WORDS   = GBUF_WORDS / 2;
  localparam int SCRATCH_BASE = GBUF_WORDS - GBUF_WORDS / 8;
  localparam int TILE         = BLOCK + 1;
  localparam int MAX_ERRORS   = 10;
  localparam int NOISE_RD     = GB_RD_PORTS - GB_RD_CORE0;
  localparam int NOISE_WR     = GB_WR_PORTS - GB_WR_CORE0;
  // verilog_format: on

  `include "tmu_fp8_rows.svh"

  // ==========================================================================
  // Clock, reset and devices
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  gb_rd_req_t [GB_RD_PORTS-1:0] rd_req;
  logic       [GB_RD_PORTS-1:0] rd_ready;
  gb_rd_rsp_t [GB_RD_PORTS-1:0] rd_rsp;
  gb_wr_req_t [GB_WR_PORTS-1:0] wr_req;
  logic       [GB_WR_PORTS-1:0] wr_ready;
  logic       [GB_WR_PORTS-1:0] wr_done;

  logic       issue_valid;
  tmu_issue_t issue;
  logic       issue_ready;
  tag_event_t release_ev;
  tag_event_t complete_ev;
  logic       abort;
  logic       busy;
  logic       stall;

  gb_rd_req_t tb_rd_req;
  gb_wr_req_t tb_wr_req;
  gb_rd_req_t tmu_rd_req;
  gb_wr_req_t tmu_wr_req;
  gb_rd_req_t noise_rd [NOISE_RD];
  gb_wr_req_t noise_wr [NOISE_WR];

  cpr_gbuf u_gbuf (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_rd_req  (rd_req),
    .o_rd_ready(rd_ready),
    .o_rd_rsp  (rd_rsp),
    .i_wr_req  (wr_req),
    .o_wr_ready(wr_ready),
    .o_wr_done (wr_done)
  );

  cpr_tmu u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_issue_valid(issue_valid),
    .i_issue      (issue),
    .o_issue_ready(issue_ready),
    .o_gb_rd_req  (tmu_rd_req),
    .i_gb_rd_ready(rd_ready[GB_RD_TMU]),
    .i_gb_rd_rsp  (rd_rsp[GB_RD_TMU]),
    .o_gb_wr_req  (tmu_wr_req),
    .i_gb_wr_ready(wr_ready[GB_WR_TMU]),
    .i_gb_wr_done (wr_done[GB_WR_TMU]),
    .o_release    (release_ev),
    .o_complete   (complete_ev),
    .i_abort      (abort),
    .o_busy       (busy),
    .o_stall      (stall)
  );

  always_comb begin
    rd_req[GB_RD_DMA] = tb_rd_req;
    wr_req[GB_WR_DMA] = tb_wr_req;
    rd_req[GB_RD_TMU] = tmu_rd_req;
    wr_req[GB_WR_TMU] = tmu_wr_req;
    for (int p = 0; p < NOISE_RD; p++) rd_req[GB_RD_CORE0+p] = noise_rd[p];
    for (int p = 0; p < NOISE_WR; p++) wr_req[GB_WR_CORE0+p] = noise_wr[p];
  end

  // ==========================================================================
  // Test state
  // ==========================================================================
  word_t    shadow   [];
  longint   cycle;
  int       errors;
  int       checks;
  int       noise_rate;

  // Issued commands waiting for their events, in issue order
  tag_t     pend_tag [$];
  int       tag_next;
  int       tmu_rd_cycles;
  int       tmu_wr_cycles;

  function automatic void fail(string msg);
    errors++;
    $error("[cycle %0d] %s", cycle, msg);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  function automatic word_t random_word();
    word_t w;
    for (int i = 0; i < WORD_W / 32; i++) w[i*32+:32] = $urandom;
    return w;
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
  end

  // ==========================================================================
  // Other ports: random reads anywhere and writes to the scratch area
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NOISE_RD; p++) noise_rd[p] <= '0;
      for (int p = 0; p < NOISE_WR; p++) noise_wr[p] <= '0;
    end else begin
      for (int p = 0; p < NOISE_RD; p++) begin
        if (!noise_rd[p].valid || rd_ready[GB_RD_CORE0+p]) begin
          noise_rd[p].valid <= ($urandom_range(99, 0) < noise_rate);
          noise_rd[p].addr  <= gaddr_t'($urandom_range(GBUF_WORDS - 1, 0));
        end
      end
      for (int p = 0; p < NOISE_WR; p++) begin
        if (!noise_wr[p].valid || wr_ready[GB_WR_CORE0+p]) begin
          noise_wr[p].valid <= ($urandom_range(99, 0) < noise_rate);
          noise_wr[p].addr  <= gaddr_t'($urandom_range(GBUF_WORDS - 1, SCRATCH_BASE));
          noise_wr[p].data  <= random_word();
        end
      end
    end
  end

  // ==========================================================================
  // Event and port monitor
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (release_ev !== complete_ev) fail("release and completion differ");
      if (complete_ev.valid) begin
        if (pend_tag.size() == 0) fail("completion without a command");
        else if (complete_ev.tag != pend_tag[0]) fail("completion out of order");
        else void'(pend_tag.pop_front());
      end
      if (rd_req[GB_RD_TMU].valid && rd_ready[GB_RD_TMU]) tmu_rd_cycles++;
      if (wr_req[GB_WR_TMU].valid && wr_ready[GB_WR_TMU]) begin
        tmu_wr_cycles++;
        if (int'(wr_req[GB_WR_TMU].addr) >= WORK_WORDS) fail("write outside the work area");
      end
    end
  end

  // ==========================================================================
  // Front-door gbuf access through the DMA ports
  // ==========================================================================
  task automatic gb_write(input int addr, input word_t data);
    tb_wr_req.valid = 1'b1;
    tb_wr_req.addr  = gaddr_t'(addr);
    tb_wr_req.data  = data;
    do @(posedge clk); while (!wr_ready[GB_WR_DMA]);
    #0;
    tb_wr_req.valid = 1'b0;
    shadow[addr] = data;
  endtask

  // Reads the work area and compares it with the expected image
  task automatic gb_check(input word_t expect_mem[], input string what);
    int issued;
    int got;
    int bad;
    issued = 0;
    got    = 0;
    bad    = 0;
    fork
      begin
        while (issued < WORK_WORDS) begin
          tb_rd_req.valid = 1'b1;
          tb_rd_req.addr  = gaddr_t'(issued);
          @(posedge clk);
          if (rd_ready[GB_RD_DMA]) issued++;
          #0;
        end
        tb_rd_req.valid = 1'b0;
      end
      begin
        while (got < WORK_WORDS) begin
          @(posedge clk);
          if (rd_rsp[GB_RD_DMA].valid) begin
            if (rd_rsp[GB_RD_DMA].data !== expect_mem[got]) begin
              bad++;
              if (bad <= 4) begin
                fail($sformatf("%s: word %0d is %h, expected %h", what, got,
                               rd_rsp[GB_RD_DMA].data, expect_mem[got]));
              end
            end
            got++;
          end
        end
      end
    join
    checks++;
  endtask

  // Reads the work area into an image
  task automatic gb_dump(output word_t image[]);
    int issued;
    int got;
    image  = new[WORK_WORDS];
    issued = 0;
    got    = 0;
    fork
      begin
        while (issued < WORK_WORDS) begin
          tb_rd_req.valid = 1'b1;
          tb_rd_req.addr  = gaddr_t'(issued);
          @(posedge clk);
          if (rd_ready[GB_RD_DMA]) issued++;
          #0;
        end
        tb_rd_req.valid = 1'b0;
      end
      begin
        while (got < WORK_WORDS) begin
          @(posedge clk);
          if (rd_rsp[GB_RD_DMA].valid) begin
            image[got] = rd_rsp[GB_RD_DMA].data;
            got++;
          end
        end
      end
    join
  endtask

  // ==========================================================================
  // Command issue
  // ==========================================================================
  task automatic issue_cmd(input cmd_tmu_t c, input int gap);
    repeat (gap) @(posedge clk);
    #0;
    issue_valid = 1'b1;
    issue.tag   = tag_t'(tag_next);
    issue.cmd   = c;
    do @(posedge clk); while (!issue_ready);
    pend_tag.push_back(tag_t'(tag_next));
    tag_next = (tag_next + 1) % NUM_TAGS;
    #0;
    issue_valid = 1'b0;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (pend_tag.size() != 0 || busy) begin
      @(posedge clk);
      guard++;
      if (guard > 200000) begin
        fail("the tensor unit does not finish");
        return;
      end
    end
    @(posedge clk);
  endtask

  // ==========================================================================
  // Tile contents
  // ==========================================================================
  // Exponents near zero, with occasional extremes and empty blocks
  function automatic int pick_exp();
    int r;
    r = $urandom_range(99, 0);
    if (r < 5) return -128;
    if (r < 10) return 127;
    if (r < 15) return $urandom_range(255, 0) - 128;
    return $urandom_range(12, 0) - 6;
  endfunction

  function automatic word_t pick_row(int style);
    word_t w;
    w = random_word();
    for (int i = 0; i < BLOCK; i++) begin
      case (style)
        1: w[i*8+:8] = '0;
        2: w[i*8+:8] = 8'($urandom_range(7, 0) - 4);
        3: w[i*8+:8] = ($urandom_range(3, 0) == 0) ? 8'h80 : 8'h7f;
        default: ;
      endcase
    end
    return w;
  endfunction

  // A tile of BLOCK rows with matching exponent bytes, all-zero rows at -128
  task automatic write_tile(input int base);
    word_t exp_word;
    for (int r = 0; r < BLOCK; r++) begin
      int    style;
      int    e;
      word_t row;
      style = $urandom_range(9, 0);
      style = (style < 6) ? 0 : (style < 7) ? 1 : (style < 9) ? 2 : 3;
      e     = (style == 1) ? -128 : pick_exp();
      row   = pick_row(style);
      exp_word[r*8+:8] = 8'(e);
      gb_write(base + 1 + r, row);
    end
    gb_write(base, exp_word);
  endtask

  task automatic fill_work();
    for (int t = 0; t + TILE <= WORK_WORDS; t += TILE) write_tile(t);
    for (int a = (WORK_WORDS / TILE) * TILE; a < WORK_WORDS; a++) gb_write(a, random_word());
  endtask

  // ==========================================================================
  // Command builders
  // ==========================================================================
  function automatic cmd_tmu_t make_cmd(tmu_kind_e kind, int src_base, int src_row, int rows,
                                        int dst_base, int dst_row, int count1, int count2,
                                        int s1, int s2, int d1, int d2);
    cmd_tmu_t c;
    c             = '0;
    c.opcode      = OP_TMU;
    c.kind        = kind;
    c.src_base    = 16'(src_base);
    c.src_row     = 5'(src_row);
    c.rows        = 6'(rows);
    c.dst_base    = 16'(dst_base);
    c.dst_row     = 5'(dst_row);
    c.count1      = 16'(count1);
    c.count2      = 16'(count2);
    c.src_stride1 = 16'(s1);
    c.src_stride2 = 16'(s2);
    c.dst_stride1 = 16'(d1);
    c.dst_stride2 = 16'(d2);
    return c;
  endfunction

  // Last word of a span of tiles, as the decoder bounds it
  function automatic int span_end(int base, int c1, int s1, int c2, int s2, int size);
    return base + (c1 - 1) * s1 + (c2 - 1) * s2 + size - 1;
  endfunction

  // A random well-formed command inside the work area, with source and
  // destination ranges apart as the decoder requires
  function automatic cmd_tmu_t random_cmd();
    cmd_tmu_t  c;
    tmu_kind_e kind;
    int        rows;
    int        src_row;
    int        dst_row;
    int        c1;
    int        c2;
    int        s1;
    int        s2;
    int        d1;
    int        d2;
    int        ssize;
    int        dsize;
    int        half;
    int        sb;
    int        db;
    int        send;
    int        dend;
    half = WORK_WORDS / 2;
    do begin
      kind    = tmu_kind_e'($urandom_range(2, 0));
      rows    = ($urandom_range(3, 0) == 0) ? BLOCK : $urandom_range(BLOCK, 1);
      src_row = $urandom_range(BLOCK - 1, 0);
      dst_row = $urandom_range(BLOCK - 1, 0);
      if (kind != TMU_APPEND) begin
        if (src_row + rows > BLOCK) src_row = BLOCK - rows;
        if (dst_row + rows > BLOCK) dst_row = BLOCK - rows;
      end
      c1 = $urandom_range(4, 1);
      c2 = $urandom_range(3, 1);
      // Strides: full tiles, some overlapping destinations across moves
      s1 = TILE * $urandom_range(2, 1);
      s2 = s1 * c1 + TILE * $urandom_range(1, 0);
      case ($urandom_range(5, 0))
        0: d1 = 0;
        1: d1 = $urandom_range(3, 1);
        default: d1 = TILE * $urandom_range(2, 1);
      endcase
      d2 = ($urandom_range(3, 0) == 0) ? 0 : TILE * $urandom_range(2 * c1, 1);
      ssize = (kind == TMU_APPEND) ? src_row + 2 : src_row + rows + 1;
      dsize = (kind == TMU_APPEND) ? rows + 1 : dst_row + rows + 1;
      if (kind == TMU_ZERO) begin
        src_row = 0;
        s1 = 0;
        s2 = 0;
      end
      // Source in one half, destination in the other
      if ($urandom_range(1, 0) == 0) begin
        sb = $urandom_range(half / 2, 0);
        db = half + $urandom_range(half / 2, 0);
      end else begin
        db = $urandom_range(half / 2, 0);
        sb = half + $urandom_range(half / 2, 0);
      end
      if (kind == TMU_ZERO) sb = 0;
      send = span_end(sb, c1, s1, c2, s2, ssize);
      dend = span_end(db, c1, d1, c2, d2, dsize);
    end while (dend >= WORK_WORDS || send >= WORK_WORDS ||
               (kind != TMU_ZERO && sb <= dend && db <= send));
    c = make_cmd(kind, sb, src_row, rows, db, dst_row, c1, c2, s1, s2, d1, d2);
    if (kind == TMU_APPEND) begin
      c.src_fp8 = 1'($urandom_range(1, 0));
      c.dst_fp8 = 1'($urandom_range(1, 0));
    end
    return c;
  endfunction

  // ==========================================================================
  // Test steps
  // ==========================================================================
  // Runs commands back to back or with gaps and checks the whole work area
  task automatic run_cmds(input cmd_tmu_t cmds[$], input int max_gap, input string what);
    foreach (cmds[i]) begin
      issue_cmd(cmds[i], $urandom_range(max_gap, 0));
      apply_moves(shadow, cmds[i], 0, cmd_moves(cmds[i]));
    end
    wait_idle();
    gb_check(shadow, what);
  endtask

  task automatic put_row(input int addr, input int e, input int vals[], input int exp_addr,
                         input int exp_byte);
    word_t w;
    word_t x;
    w = '0;
    foreach (vals[i]) w[i*8+:8] = 8'(vals[i]);
    gb_write(addr, w);
    x = shadow[exp_addr];
    x[exp_byte*8+:8] = 8'(e);
    gb_write(exp_addr, x);
  endtask

  // Directed V append cases, each checked against the reference
  task automatic directed_append();
    cmd_tmu_t q[$];
    int       v[];
    int       src;
    int       dst;
    v   = new[BLOCK];
    src = WORK_WORDS / 2;
    dst = 0;

    // Token beyond the block's range raises the exponent of channel 0
    foreach (v[i]) v[i] = (i == 0) ? 100 : 7;
    put_row(src + 1 + 0, 2, v, src, 0);
    foreach (v[i]) v[i] = 37 - i;
    put_row(dst + 1, -3, v, dst, 0);
    q.push_back(make_cmd(TMU_APPEND, src, 0, 1, dst, 5 % BLOCK, 1, 1, 0, 0, 0, 0));
    run_cmds(q, 0, "append raising the exponent");
    q.delete();

    // Append into an empty block: exponent -128 and zeros
    foreach (v[i]) v[i] = 0;
    for (int r = 0; r < BLOCK; r++) put_row(dst + TILE + 1 + r, -128, v, dst + TILE, r);
    for (int r = 0; r < BLOCK; r++) begin
      int t[];
      t = new[BLOCK];
      foreach (t[i]) t[i] = $urandom_range(255, 0) - 128;
      if (r == 1) t = '{default: 0};
      put_row(src + TILE + 1 + r, $urandom_range(20, 0) - 10, t, src + TILE, r);
    end
    q.push_back(make_cmd(TMU_APPEND, src + TILE, 3, BLOCK, dst + TILE, 0, 1, 1, 0, 0, 0, 0));
    run_cmds(q, 0, "append into empty blocks");
    q.delete();

    // Append at position BLOCK-1, then at 0 of the next tile
    q.push_back(make_cmd(TMU_APPEND, src + 2 * TILE, 0, BLOCK, dst + 2 * TILE, BLOCK - 1, 1, 1,
                         0, 0, 0, 0));
    q.push_back(make_cmd(TMU_APPEND, src + 2 * TILE, 1, BLOCK, dst + 3 * TILE, 0, 1, 1,
                         0, 0, 0, 0));
    run_cmds(q, 0, "append at the last position, then a new tile");
    q.delete();

    // -128 appended at the largest exponent
    foreach (v[i]) v[i] = -128;
    put_row(src + 4 * TILE + 1, 127, v, src + 4 * TILE, 0);
    for (int r = 0; r < BLOCK; r++) begin
      int t[];
      t = new[BLOCK];
      foreach (t[i]) t[i] = (r % 3 == 0) ? -128 : $urandom_range(255, 0) - 128;
      put_row(dst + 4 * TILE + 1 + r, (r % 2 == 0) ? 127 : 120, t, dst + 4 * TILE, r);
    end
    q.push_back(make_cmd(TMU_APPEND, src + 4 * TILE, 0, BLOCK, dst + 4 * TILE, BLOCK / 2, 1, 1,
                         0, 0, 0, 0));
    run_cmds(q, 0, "append of -128 at exponent 127");
    q.delete();

    // Repeated appends into one tile and position, each reading the last
    q.push_back(make_cmd(TMU_APPEND, src + 5 * TILE, 2, BLOCK, dst + 5 * TILE, 1, 4, 1,
                         TILE, 0, 0, 0));
    run_cmds(q, 0, "appends into one tile");
    q.delete();
  endtask

  // ==========================================================================
  // MXFP8 V append
  // ==========================================================================
  function automatic cmd_tmu_t make_append(bit src_fp8, bit dst_fp8, int src_base, int src_row,
                                           int rows, int dst_base, int pos);
    cmd_tmu_t c;
    c         = make_cmd(TMU_APPEND, src_base, src_row, rows, dst_base, pos, 1, 1, 0, 0, 0, 0);
    c.src_fp8 = src_fp8;
    c.dst_fp8 = dst_fp8;
    return c;
  endfunction

  // The reference package against the model's rows, then the same rows
  // through the tensor unit
  task automatic model_rows();
    cmd_tmu_t q[$];
    int       bad;
    int       src;
    int       dst;
    bad = 0;
    for (int r = 0; r < MODEL_ROWS; r++) begin
      word_t    mem[];
      cmd_tmu_t c;
      word_t    row_expect;
      int       exp_expect;
      mem    = new[4];
      mem[0] = word_t'(MODEL_SRC_EXP[r]);
      mem[1] = word_t'(MODEL_TOKEN[r]);
      mem[2] = word_t'(MODEL_OLD_EXP[r]);
      mem[3] = word_t'(MODEL_OLD[r]);
      c      = make_append(MODEL_SRC_FP8[r], MODEL_DST_FP8[r], 0, 0, 1, 2, MODEL_POS[r]);
      apply_move(mem, c, 0, 0, 1);
      row_expect = (BLOCK == 32) ? word_t'(MODEL_ROW_32[r]) : word_t'(MODEL_ROW_8[r]);
      exp_expect = (BLOCK == 32) ? int'(MODEL_EXP_32[r]) : int'(MODEL_EXP_8[r]);
      if (mem[3] !== row_expect || int'(mem[2][7:0]) != exp_expect) begin
        bad++;
        fail($sformatf("reference differs from the model on row %0d: %h at %0d, model %h at %0d",
                       r, mem[3], $signed(mem[2][7:0]), row_expect, $signed(8'(exp_expect))));
      end
    end
    checks++;
    $display("model rows: %0d rows, %0d differ from the reference", MODEL_ROWS, bad);

    // One tile pair a row, each source of two words and destination of two
    for (int r = 0; r < MODEL_ROWS; r++) begin
      src = WORK_WORDS / 2 + 2 * r;
      dst = 2 * r;
      gb_write(src, word_t'(MODEL_SRC_EXP[r]));
      gb_write(src + 1, word_t'(MODEL_TOKEN[r]));
      gb_write(dst, word_t'(MODEL_OLD_EXP[r]));
      gb_write(dst + 1, word_t'(MODEL_OLD[r]));
      q.push_back(make_append(MODEL_SRC_FP8[r], MODEL_DST_FP8[r], src, 0, 1, dst,
                              MODEL_POS[r]));
    end
    run_cmds(q, 0, "model rows");
  endtask

  // Exponents at the edges of the FI32 conversion of E4M3 and near zero
  function automatic int edge_exp(int k);
    int exps[8];
    exps = '{-128, -120, -119, 127, 0, -3, -125, 5};
    return exps[k%8];
  endfunction

  // Tokens: 0x7F, 0xFF, 0x80, zero, 1.8125 and 1.9 x 2^6 as MXINT8, and
  // random codes
  function automatic int edge_token(int k);
    int tokens[8];
    tokens = '{'h7f, 'hff, 'h80, 0, 116, 122, -116, 'h77};
    return (k < 8) ? tokens[k] : $urandom_range(255, 0);
  endfunction

  // Every E4M3 code among the older elements, in all four pairs of formats
  task automatic directed_fp8();
    cmd_tmu_t q[$];
    int       v[];
    int       src;
    int       dst;
    int       tile;
    v = new[BLOCK];

    tile = 0;
    for (int code = 0; code < 256; code += BLOCK * BLOCK) begin
      for (int pair = 0; pair < 4; pair++) begin
        src = WORK_WORDS / 2 + tile * TILE;
        dst = tile * TILE;
        for (int r = 0; r < BLOCK; r++) begin
          foreach (v[i]) v[i] = (code + r * BLOCK + i) % 256;
          put_row(dst + 1 + r, edge_exp(r + pair), v, dst, r);
          foreach (v[i]) v[i] = edge_token((i + r) % BLOCK);
          put_row(src + 1 + r, edge_exp(r + 3 * pair + 1), v, src, r);
        end
        q.push_back(make_append(pair[1], pair[0], src, (tile * 3) % BLOCK, BLOCK, dst,
                                (tile * 5 + pair) % BLOCK));
        tile++;
      end
    end
    run_cmds(q, 0, "MXFP8 append over every code");
    q.delete();

    // Rows whose older elements are all zero, 0x80 among them
    for (int pair = 0; pair < 4; pair++) begin
      src = WORK_WORDS / 2 + tile * TILE;
      dst = tile * TILE;
      for (int r = 0; r < BLOCK; r++) begin
        foreach (v[i]) v[i] = (pair[0] && (i + r) % 3 == 0) ? 'h80 : 0;
        put_row(dst + 1 + r, (r % 2 == 0) ? -128 : edge_exp(r), v, dst, r);
        foreach (v[i]) v[i] = edge_token(i + r);
        put_row(src + 1 + r, edge_exp(r + pair), v, src, r);
      end
      q.push_back(make_append(pair[1], pair[0], src, pair, BLOCK, dst, (3 * pair) % BLOCK));
      tile++;
    end
    run_cmds(q, 0, "MXFP8 append into empty rows");
    q.delete();

    // Repeated appends into one tile, each rounding the last result again
    for (int pair = 0; pair < 4; pair++) begin
      src = WORK_WORDS / 2 + tile * TILE;
      dst = tile * TILE;
      for (int r = 0; r < BLOCK; r++) begin
        foreach (v[i]) v[i] = $urandom_range(255, 0);
        put_row(dst + 1 + r, $urandom_range(8, 0) - 4, v, dst, r);
        foreach (v[i]) v[i] = $urandom_range(255, 0);
        put_row(src + 1 + r, $urandom_range(8, 0) - 4 + 2 * r, v, src, r);
      end
      // A source stride of one word takes each move's exponents from a row
      q.push_back(make_cmd(TMU_APPEND, src, 0, BLOCK, dst, pair % BLOCK, 4, 1, 1, 0, 0, 0));
      q[$].src_fp8 = pair[1];
      q[$].dst_fp8 = pair[0];
      tile++;
    end
    run_cmds(q, 0, "MXFP8 appends into one tile");
  endtask

  task automatic directed_copy_zero();
    cmd_tmu_t q[$];
    int       src;
    int       dst;
    src = WORK_WORDS / 2 + 8 * TILE;
    dst = 8 * TILE;
    // Row copies with exponent byte merge, whole tile and a single row
    q.push_back(make_cmd(TMU_COPY, src, 0, BLOCK, dst, 0, 2, 1, TILE, 0, TILE, 0));
    q.push_back(make_cmd(TMU_COPY, src + 2 * TILE, BLOCK / 2, BLOCK / 2, dst + 2 * TILE, 1, 1, 1,
                         0, 0, 0, 0));
    q.push_back(make_cmd(TMU_COPY, src + 3 * TILE, BLOCK - 1, 1, dst + 3 * TILE, BLOCK - 1, 3, 2,
                         1, 2 * TILE, TILE, 3 * TILE));
    run_cmds(q, 0, "copies");
    q.delete();
    // Zero fill of part of a tile and of whole tiles
    q.push_back(make_cmd(TMU_ZERO, 0, 0, 3, dst + 12 * TILE, 2, 1, 1, 0, 0, 0, 0));
    q.push_back(make_cmd(TMU_ZERO, 0, 0, BLOCK, dst + 13 * TILE, 0, 2, 2, 0, 0, TILE, 2 * TILE));
    run_cmds(q, 0, "zero fill");
    q.delete();
    // A copy that reads what the command prior it wrote
    q.push_back(make_cmd(TMU_APPEND, src + 4 * TILE, 0, BLOCK, dst + 17 * TILE, 3, 1, 1,
                         0, 0, 0, 0));
    q.push_back(make_cmd(TMU_COPY, dst + 17 * TILE, 0, BLOCK, src + 5 * TILE, 0, 1, 1,
                         0, 0, 0, 0));
    q.push_back(make_cmd(TMU_ZERO, 0, 0, 2, src + 5 * TILE, 1, 1, 1, 0, 0, 0, 0));
    run_cmds(q, 0, "dependent commands");
  endtask

  // Rate with no other traffic: a move of disjoint tiles costs one cycle
  // per word read, its end riding on the next move's first read
  task automatic rate_check(input tmu_kind_e kind, input int rows, input int moves);
    cmd_tmu_t c;
    longint   start;
    longint   cycles;
    int       reads;
    int       limit;
    int       src;
    src = (kind == TMU_ZERO) ? 0 : WORK_WORDS / 2;
    c = make_cmd(kind, src, 0, rows, 0, 0, moves, 1, (kind == TMU_ZERO) ? 0 : TILE, 0, TILE, 0);
    case (kind)
      TMU_COPY: reads = rows + 2;
      TMU_ZERO: reads = rows + 1;
      default:  reads = rows + 3;
    endcase
    start = cycle;
    issue_cmd(c, 0);
    apply_moves(shadow, c, 0, cmd_moves(c));
    while (pend_tag.size() != 0) @(posedge clk);
    cycles = cycle - start;
    // With two banks the unit's own read and write ports meet on a bank in
    // most cycles, so there a move may take one cycle per word read and
    // written.
    limit = (NUM_BANKS > 2) ? moves * reads + 30 : moves * (reads + rows + 1) + 30;
    $display("rate: kind %0d, %0d moves of %0d rows in %0d cycles, limit %0d", kind, moves, rows,
             cycles, limit);
    if (cycles > limit) fail($sformatf("moves took %0d cycles, limit %0d", cycles, limit));
    wait_idle();
    gb_check(shadow, "rate");
  endtask

  // Aborts a command part way; the result must be a prefix of its moves
  // and a prefix of rows of the move in progress
  task automatic abort_case(input cmd_tmu_t c, input int delay);
    word_t  prior[];
    word_t  image[];
    word_t  trial[];
    bit     found;
    int     found_move;
    int     found_rows;
    prior = new[WORK_WORDS];
    for (int a = 0; a < WORK_WORDS; a++) prior[a] = shadow[a];
    issue_cmd(c, 0);
    repeat (delay) @(posedge clk);
    #0;
    abort = 1'b1;
    wait_idle();
    #0;
    abort = 1'b0;
    gb_dump(image);
    found = 0;
    trial = new[WORK_WORDS];
    for (int a = 0; a < WORK_WORDS; a++) trial[a] = prior[a];
    for (int n = 0; n <= cmd_moves(c) && !found; n++) begin
      for (int j = 0; j <= int'(c.rows) && !found; j++) begin
        word_t t2[];
        t2 = new[WORK_WORDS];
        for (int a = 0; a < WORK_WORDS; a++) t2[a] = trial[a];
        if (n < cmd_moves(c)) apply_move(t2, c, n % int'(c.count1), n / int'(c.count1), j);
        else if (j > 0) break;
        found = 1;
        for (int a = 0; a < WORK_WORDS; a++) begin
          if (t2[a] !== image[a]) begin
            found = 0;
            break;
          end
        end
        if (found) begin
          found_move = n;
          found_rows = j;
        end
      end
      if (n < cmd_moves(c)) apply_move(trial, c, n % int'(c.count1), n / int'(c.count1),
                                       int'(c.rows));
    end
    if (!found) fail("aborted command left a state that is no prefix of its moves");
    else $display("abort after %0d cycles: %0d whole moves and %0d rows", delay, found_move,
                  found_rows);
    for (int a = 0; a < WORK_WORDS; a++) shadow[a] = image[a];
    checks++;
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    cmd_tmu_t q[$];
    int       seed_cmds;
    shadow      = new[GBUF_WORDS];
    errors      = 0;
    checks      = 0;
    cycle       = 0;
    tag_next    = 0;
    noise_rate  = 0;
    issue_valid = 1'b0;
    issue       = '0;
    abort       = 1'b0;
    tb_rd_req   = '0;
    tb_wr_req   = '0;
    rst_n       = 1'b0;
    repeat (5) @(posedge clk);
    #0;
    rst_n = 1'b1;
    @(posedge clk);

    fill_work();
    gb_check(shadow, "initial image");

    directed_append();
    model_rows();
    directed_fp8();
    directed_copy_zero();
    rate_check(TMU_COPY, BLOCK, 16);
    rate_check(TMU_COPY, 1, 32);
    rate_check(TMU_ZERO, 1, 32);
    rate_check(TMU_APPEND, BLOCK, 8);

    // Random commands, one at a time and back to back
    for (int round = 0; round < 6; round++) begin
      noise_rate = (round % 3) * 30;
      q.delete();
      seed_cmds = $urandom_range(6, 2);
      for (int i = 0; i < seed_cmds; i++) q.push_back(random_cmd());
      run_cmds(q, (round % 2) * 5, $sformatf("random round %0d", round));
    end

    // Aborts at several points, with and without other traffic
    for (int k = 0; k < 6; k++) begin
      cmd_tmu_t c;
      noise_rate = (k % 2) * 40;
      do c = random_cmd(); while (cmd_moves(c) < 3);
      abort_case(c, $urandom_range(10 + 3 * k * BLOCK, 1));
    end
    noise_rate = 0;

    // Work after an abort is unaffected
    q.delete();
    for (int i = 0; i < 4; i++) q.push_back(random_cmd());
    run_cmds(q, 0, "after abort");

    if (errors == 0) begin
      $display("PASS tb_tmu: %0d images checked, %0d reads and %0d writes by the tensor unit",
               checks, tmu_rd_cycles, tmu_wr_cycles);
    end else begin
      $display("FAIL tb_tmu: %0d errors", errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
