// ============================================================================
// tb_core.sv  Matrix core testbench with a gbuf model
// ============================================================================
// The gbuf model and the checkers are behavioral, with queues and counters
// updated in place.
/* verilator lint_off BLKSEQ */
// The checkers read only the command and row fields that TMATMUL uses.
/* verilator lint_off UNUSEDSIGNAL */

module tb_core;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_core_pkg::*;
  import cpr_lut_pkg::*;

  localparam int unsigned MAX_CMDS = 64;
  localparam int unsigned RD_PORTS = 3;
  // Cycles from the MPA's row issue decision to the MAC row at the ACC
  localparam int unsigned ISSUE_TO_ROW = 6;

  // ==========================================================================
  // Clock, reset and settings
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  string  case_dir;
  int     rd_ready_pct;
  int     ppa_ready_pct;
  int     max_grant_delay;
  int     wr_ready_pct;
  int     issue_gap_max;
  int     timeout_cycles;
  bit     check_rate;
  real    min_rate;
  int     abort_cycle;
  int     errors;
  longint cycle;

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "tb_core: +case=<directory> is required");
    end
    if (!$value$plusargs("rd_ready_pct=%d", rd_ready_pct)) rd_ready_pct = 75;
    if (!$value$plusargs("ppa_ready_pct=%d", ppa_ready_pct)) ppa_ready_pct = rd_ready_pct;
    if (!$value$plusargs("max_grant_delay=%d", max_grant_delay)) max_grant_delay = 3;
    if (!$value$plusargs("wr_ready_pct=%d", wr_ready_pct)) wr_ready_pct = 75;
    if (!$value$plusargs("issue_gap_max=%d", issue_gap_max)) issue_gap_max = 4;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 200000;
    check_rate = $test$plusargs("check_rate");
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    if (!$value$plusargs("abort_cycle=%d", abort_cycle)) abort_cycle = 0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                       issue_valid;
  core_issue_t                issue;
  logic                       issue_ready;
  gb_rd_req_t  [RD_PORTS-1:0] rd_req;
  logic        [RD_PORTS-1:0] rd_ready;
  gb_rd_rsp_t  [RD_PORTS-1:0] rd_rsp;
  gb_wr_req_t                 wr_req;
  logic                       wr_ready;
  logic                       wr_done;
  tag_event_t                 release_event;
  tag_event_t                 complete_event;
  logic                       abort;
  logic                       busy;
  logic                       stall;
  logic                       ppa_busy;
  logic                       ppa_stall;
  logic                       red_cmd_valid;

  // The cases here use no function, so the table engine is left out
  logic  [LUT_GROUPS-1:0] lut_req_valid;
  func_e                  lut_req_func;
  fi32_t [LUT_LANES-1:0]  lut_req_value;
  logic                   lut_want;
  logic                   lut_full;
  logic                   lut_post;
  logic                   load_valid;
  logic                   load_first;
  func_e                  load_func;
  word_t                  load_data;
  logic                   lut_busy;
  logic                   lut_stall;

  cpr_core dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_issue_valid (issue_valid),
    .i_issue       (issue),
    .o_issue_ready (issue_ready),
    .o_opa_rd_req  (rd_req[1:0]),
    .i_opa_rd_ready(rd_ready[1:0]),
    .i_opa_rd_rsp  (rd_rsp[1:0]),
    .o_ppa_rd_req  (rd_req[2]),
    .i_ppa_rd_ready(rd_ready[2]),
    .i_ppa_rd_rsp  (rd_rsp[2]),
    .o_ppa_wr_req  (wr_req),
    .i_ppa_wr_ready(wr_ready),
    .i_ppa_wr_done (wr_done),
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
    .o_red_cmd_valid(red_cmd_valid),
    .i_red_cmd_ready(1'b0),
    .i_red_busy     (1'b0),
    .i_red_rd_req   ('0),
    .i_red_wr_req   ('0),
    .i_red_release  ('0),
    .i_red_complete ('0),
    .o_release     (release_event),
    .o_complete    (complete_event),
    .i_abort       (abort),
    .o_busy        (busy),
    .o_stall       (stall),
    .o_ppa_busy    (ppa_busy),
    .o_ppa_stall   (ppa_stall),
    .o_lut_busy    (lut_busy),
    .o_lut_stall   (lut_stall)
  );

  // ==========================================================================
  // Gbuf model
  // ==========================================================================
  word_t mem[GBUF_WORDS];

  typedef struct {
    gaddr_t addr;
    longint due;
  } rd_pending_t;

  rd_pending_t rd_queue      [RD_PORTS] [$];
  longint      operand_words;
  longint      ppa_words;
  longint      last_grant    [RD_PORTS];

  // Read ports: random ready, a random grant delay, fixed latency after
  // the grant and in-order return per port. The PPA read port, port 2, may
  // take its own ready rate.
  always_ff @(posedge clk) begin
    for (int p = 0; p < RD_PORTS; p++) begin
      if (!rst_n) begin
        rd_ready[p]     <= 1'b0;
        rd_rsp[p].valid <= 1'b0;
        last_grant[p] = 0;
        rd_queue[p].delete();
        operand_words = 0;
        ppa_words = 0;
      end else begin
        rd_ready[p] <= ($urandom_range(99) < 32'((p == 2) ? ppa_ready_pct : rd_ready_pct));
        if (rd_req[p].valid && rd_ready[p]) begin
          rd_pending_t pend;
          longint      grant;
          grant = cycle + longint'($urandom_range(max_grant_delay));
          if (grant <= last_grant[p]) begin
            grant = last_grant[p] + 1;
          end
          last_grant[p] = grant;
          pend.addr     = rd_req[p].addr;
          pend.due      = grant + longint'(GB_RD_LATENCY);
          rd_queue[p].push_back(pend);
          if (p < 2) begin
            operand_words++;
          end else begin
            ppa_words++;
          end
        end
        if (rd_queue[p].size() != 0 && rd_queue[p][0].due <= cycle) begin
          rd_pending_t head;
          head = rd_queue[p].pop_front();
          rd_rsp[p].valid <= 1'b1;
          rd_rsp[p].data  <= mem[head.addr];
        end else begin
          rd_rsp[p].valid <= 1'b0;
          rd_rsp[p].data  <= 'x;
        end
      end
    end
  end

  // Write port: random ready, write at acceptance, done in order
  longint wr_done_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ready <= 1'b0;
      wr_done  <= 1'b0;
      wr_done_queue.delete();
    end else begin
      wr_ready <= ($urandom_range(99) < 32'(wr_ready_pct));
      if (wr_req.valid && wr_ready) begin
        mem[wr_req.addr] <= wr_req.data;
        wr_done_queue.push_back(cycle + longint'($urandom_range(1, 4)));
      end
      if (wr_done_queue.size() != 0 && wr_done_queue[0] <= cycle) begin
        void'(wr_done_queue.pop_front());
        wr_done <= 1'b1;
      end else begin
        wr_done <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Vector files
  // ==========================================================================
  cmd_raw_t cmds       [MAX_CMDS];
  int       num_cmds;
  gaddr_t   expect_addr[       $];
  word_t    expect_data[       $];

  function automatic bit skip_line(string line);
    return line.len() < 2 || line.substr(0, 1) == "//" || line.substr(0, 0) == "#";
  endfunction

  task automatic load_words(string path, bit to_memory);
    int           fd;
    string        line;
    logic  [31:0] addr;
    word_t        data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_core: cannot open %s", path);
    end
    while ($fgets(
      line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h %h", addr, data) != 2) begin
        $fatal(1, "tb_core: bad line in %s: %s", path, line);
      end
      if (to_memory) begin
        mem[gaddr_t'(addr)] = data;
      end else begin
        expect_addr.push_back(gaddr_t'(addr));
        if (addr >= GBUF_WORDS) begin
          $fatal(1, "tb_core: address %h beyond the gbuf in %s", addr, path);
        end
        expect_data.push_back(data);
      end
    end
    $fclose(fd);
  endtask

  task automatic load_cmds(string path);
    int       fd;
    string    line;
    cmd_raw_t raw;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_core: cannot open %s", path);
    end
    num_cmds = 0;
    while ($fgets(
      line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h", raw) != 1) begin
        $fatal(1, "tb_core: bad line in %s: %s", path, line);
      end
      cmds[num_cmds] = raw;
      num_cmds++;
    end
    $fclose(fd);
    if (num_cmds == 0) begin
      $fatal(1, "tb_core: no commands in %s", path);
    end
  endtask

  // ==========================================================================
  // MAC row checker
  // ==========================================================================
  // Each row leaving the MPA is recomputed here from the gbuf image, in the
  // order the tile loops define.
  int     cur_cmd;
  int     cur_seg;
  int     cur_n_base;
  int     cur_i;
  int     cur_j;
  int     cur_k;
  int     cur_r;
  int     rows_checked;
  longint first_row_cycle;
  longint last_row_cycle;
  logic   next_buf;
  logic   tile_buf;
  logic   tile_last;
  logic   tile_close;
  int     num_accepted;

  // Abort bound: a command with a tile in progress when the abort reaches
  // the issue stage closes on that tile, and any other started command on
  // its first tile
  longint abort_row_cycle;
  bit     abort_snapped;
  int     snap_cmd;
  bit     snap_open;
  int     rows_after      [MAX_CMDS];
  int     tiles_after     [MAX_CMDS];

  // Rows and row window of each command
  int     cmd_rows        [MAX_CMDS];
  longint cmd_first       [MAX_CMDS];
  longint cmd_last        [MAX_CMDS];

  function automatic int group_rows(int rows, int g);
    int left;
    left = rows - g * BLOCK;
    return (left < BLOCK) ? left : BLOCK;
  endfunction

  function automatic int tile_elem(gaddr_t base, op_fmt_e fmt, int r, int e);
    word_t w;
    if (fmt == FMT_MXINT4) begin
      w = mem[gaddr_t'(base+gaddr_t'(1+r/2))];
      return int'(signed'(w[(r%2)*BLOCK*4+e*4+:4]));
    end
    w = mem[gaddr_t'(base+gaddr_t'(1+r))];
    return int'(signed'(w[e*8+:8]));
  endfunction

  function automatic int tile_exp(gaddr_t base, int r);
    word_t w;
    w = mem[base];
    return int'(signed'(w[r*8+:8]));
  endfunction

  // E4M3 code as a multiple of 2^-9, 0x7F as 448 and 0xFF as -448
  function automatic int e4m3_ninths(int code);
    int e;
    int f;
    int mag;
    e = (code >> 3) & 15;
    f = code & 7;
    if (e == 15 && f == 7) f = 6;
    mag = (e == 0) ? f : ((8 + f) << (e - 1));
    return (code & 128) != 0 ? -mag : mag;
  endfunction

  // Twice an E2M1 element
  function automatic int e2m1_twice(int code);
    int mag;
    case (code & 7)
      0: mag = 0;
      1: mag = 1;
      2: mag = 2;
      3: mag = 3;
      4: mag = 4;
      5: mag = 6;
      6: mag = 8;
      default: mag = 12;
    endcase
    return (code & 8) != 0 ? -mag : mag;
  endfunction

  // Magnitude shifted right, rounded to nearest even
  function automatic int shift_even(int mag, int shift);
    int kept;
    int rest;
    int half;
    if (shift <= 0) return mag << -shift;
    if (shift > 20) return 0;
    kept = mag >> shift;
    rest = mag - (kept << shift);
    half = 1 << (shift - 1);
    if (rest > half || (rest == half && (kept & 1) != 0)) kept++;
    return kept;
  endfunction

  // Row r of a tile as the array takes it: the integers and the operand
  // exponent X + A, after section 3.6 of the specification
  task automatic operand_row(gaddr_t base, op_fmt_e fmt, bit fp, int r, output int ints[BLOCK],
                             output int op_exp);
    int ninths[BLOCK];
    int top;
    int bits;
    int mag;
    op_exp = tile_exp(base, r);
    if (!fp) begin
      for (int e = 0; e < BLOCK; e++) ints[e] = tile_elem(base, fmt, r, e);
      return;
    end
    if (fmt == FMT_MXINT4) begin
      for (int e = 0; e < BLOCK; e++) ints[e] = e2m1_twice(tile_elem(base, fmt, r, e));
      op_exp -= 1;
      return;
    end
    top = 0;
    for (int e = 0; e < BLOCK; e++) begin
      ninths[e] = e4m3_ninths(tile_elem(base, fmt, r, e) & 255);
      mag = ninths[e] < 0 ? -ninths[e] : ninths[e];
      if (mag > top) top = mag;
    end
    bits = 0;
    while ((top >> bits) != 0) bits++;
    for (int e = 0; e < BLOCK; e++) begin
      mag = shift_even(ninths[e] < 0 ? -ninths[e] : ninths[e], bits - 7);
      ints[e] = ninths[e] < 0 ? -mag : mag;
    end
    // The largest element scales to 64 to 127, so A = bits - 16
    if (top != 0) op_exp += bits - 16;
  endtask

  // Causal diagonal of tile (i, j), clamped as the descriptor carries it
  function automatic int tile_diag(cmd_mm_t c, bit in0_stat, int ti, int tj);
    int m0;
    int n0;
    int d;
    m0 = (in0_stat ? tj : ti) * BLOCK;
    n0 = (in0_stat ? ti : tj) * BLOCK;
    d  = (int'(c.init_a) + m0) - (int'(c.init_b) + n0);
    if (d > int'(BLOCK) - 1) d = int'(BLOCK) - 1;
    if (d < -int'(BLOCK)) d = -int'(BLOCK);
    return d;
  endfunction

  task automatic check_row(mac_row_t row);
    cmd_mm_t c;
    mm_seg_t g;
    bit      in0_stat;
    int      stat_rows;
    int      strm_rows;
    int      ni;
    int      nj;
    int      nr;
    int      nl;
    op_fmt_e stat_fmt;
    op_fmt_e strm_fmt;
    bit      stat_fp;
    bit      strm_fp;
    int      s_ints[BLOCK];
    int      t_ints[BLOCK];
    int      t_exp;
    gaddr_t  stat_addr;
    gaddr_t  strm_addr;
    gaddr_t  out_addr;
    int      s_exp;
    int      dot;
    bit      bad;
    bit      last_of_cmd;
    bit [5:0] fields_bad;
    diag_t   want_diag;

    if (cur_cmd >= num_accepted) begin
      $display("ERROR tb_core: MAC row after the last command");
      errors++;
      return;
    end
    c         = cmd_mm_t'(cmds[cur_cmd]);
    g         = c.seg[cur_seg];
    in0_stat  = g.in0_stationary;
    stat_rows = in0_stat ? int'(c.m) : int'(g.n);
    strm_rows = in0_stat ? int'(g.n) : int'(c.m);
    stat_fmt  = in0_stat ? c.in0_fmt : c.in1_fmt;
    strm_fmt  = in0_stat ? c.in1_fmt : c.in0_fmt;
    stat_fp   = in0_stat ? c.in0_fp : c.in1_fp;
    strm_fp   = in0_stat ? c.in1_fp : c.in0_fp;
    ni        = (strm_rows + BLOCK - 1) / BLOCK;
    nj        = (stat_rows + BLOCK - 1) / BLOCK;
    nr        = group_rows(strm_rows, cur_i);
    nl        = group_rows(stat_rows, cur_j);
    if (in0_stat) begin
      stat_addr = gaddr_t'(int'(c.in0_base) + cur_j * int'(c.in0_pitch_g) + cur_k * int'(c.in0_pitch_k));
      strm_addr = gaddr_t'(int'(g.in1_base) + cur_i * int'(c.in1_pitch_g) + cur_k * int'(c.in1_pitch_k));
    end else begin
      stat_addr = gaddr_t'(int'(g.in1_base) + cur_j * int'(c.in1_pitch_g) + cur_k * int'(c.in1_pitch_k));
      strm_addr = gaddr_t'(int'(c.in0_base) + cur_i * int'(c.in0_pitch_g) + cur_k * int'(c.in0_pitch_k));
    end
    out_addr = gaddr_t'(int'(g.out_base) + cur_i * int'(c.out_pitch_g) + cur_j * int'(c.out_pitch_k));

    last_of_cmd = (cur_i == ni - 1 && cur_j == nj - 1 && cur_seg == int'(c.nseg_m1));
    bad = 1'b0;
    if (int'(row.row) != cur_r || row.first != (cur_k == 0) || row.last != (cur_k == int'(c.k) - 1)) begin
      bad = 1'b1;
    end
    if (row.desc_valid != (cur_k == 0 && cur_r == 0)) begin
      bad = 1'b1;
    end
    if (cur_k == 0 && cur_r == 0) begin
      tile_buf   = next_buf;
      next_buf   = !next_buf;
      tile_last  = row.desc.last_tile;
      tile_close = 1'b0;
      if (abort_snapped) begin
        tiles_after[cur_cmd]++;
        if ((cur_cmd == snap_cmd && snap_open) || tiles_after[cur_cmd] > 1) begin
          $display("ERROR tb_core: cmd %0d starts tile (%0d,%0d) after the abort", cur_cmd, cur_i,
                   cur_j);
          errors++;
        end
      end
      // After an abort the command may close on any tile
      if (row.desc.tag != tag_t'(cur_cmd) || row.desc.fmt != c.out_fmt ||
          row.desc.masked != c.out_masked || row.desc.out_addr != out_addr ||
          int'(row.desc.rows) != nr || int'(row.desc.lanes) != nl ||
          (abort_cycle == 0 && row.desc.last_tile != last_of_cmd) ||
          (last_of_cmd && !row.desc.last_tile)) begin
        $display("ERROR tb_core: tile descriptor mismatch cmd %0d tile (%0d,%0d)", cur_cmd, cur_i,
                 cur_j);
        errors++;
      end
      // Segment, position and init fields for the PPA and the ACC
      fields_bad[0] = int'(row.desc.seg) != cur_seg;
      fields_bad[1] = row.desc.in0_stat != in0_stat || row.desc.rotary != g.rotary;
      fields_bad[2] = int'(row.desc.m_tile) != (in0_stat ? cur_j : cur_i) ||
                      int'(row.desc.n_tile) != (in0_stat ? cur_i : cur_j);
      fields_bad[3] = int'(row.desc.n_base) != cur_n_base;
      fields_bad[4] = row.desc.causal != (c.init == INIT_CAUSAL) ||
                      row.desc.preload != (c.init == INIT_PSUM);
      want_diag = diag_t'(tile_diag(c, in0_stat, cur_i, cur_j));
      fields_bad[5] = c.init == INIT_CAUSAL && row.desc.diag != want_diag;
      if (fields_bad != '0) begin
        $display(
          "ERROR tb_core: fields %b wrong on cmd %0d seg %0d tile (%0d,%0d): seg %0d in0_stat %0d m_tile %0d n_tile %0d n_base %0d causal %0d diag %0d (%0d) preload %0d",
          fields_bad, cur_cmd, cur_seg, cur_i, cur_j, row.desc.seg, row.desc.in0_stat,
          row.desc.m_tile, row.desc.n_tile, row.desc.n_base, row.desc.causal,
          $signed({row.desc.diag[DIAG_W-1], row.desc.diag}), $signed({want_diag[DIAG_W-1], want_diag}),
          row.desc.preload);
        errors++;
      end
    end
    if (row.buf_sel != tile_buf) begin
      bad = 1'b1;
    end
    // Close only after an abort, on the last K step of a tile not already last
    if (row.close && (!abort_snapped && abort_row_cycle < 0 || !row.last || tile_last)) begin
      $display("ERROR tb_core: close on cmd %0d tile (%0d,%0d) k %0d row %0d", cur_cmd, cur_i,
               cur_j, cur_k, cur_r);
      errors++;
    end
    if (cur_r == nr - 1 && cur_k == int'(c.k) - 1) begin
      tile_close = row.close;
    end
    if (abort_snapped) begin
      rows_after[cur_cmd]++;
    end
    if (cmd_rows[cur_cmd] == 0) begin
      cmd_first[cur_cmd] = cycle;
    end
    cmd_last[cur_cmd] = cycle;
    cmd_rows[cur_cmd]++;
    operand_row(strm_addr, strm_fmt, strm_fp, cur_r, s_ints, s_exp);
    for (int l = 0; l < BLOCK; l++) begin
      dot = 0;
      if (l < nl) begin
        operand_row(stat_addr, stat_fmt, stat_fp, l, t_ints, t_exp);
        for (int e = 0; e < BLOCK; e++) begin
          dot += s_ints[e] * t_ints[e];
        end
        if (int'(row.exp[l]) != s_exp + t_exp) begin
          bad = 1'b1;
        end
      end
      if (int'(row.dot[l]) != dot) begin
        bad = 1'b1;
      end
    end
    if (bad) begin
      if (errors < 20) begin
        $display(
          "ERROR tb_core: MAC row mismatch cmd %0d i %0d j %0d k %0d row %0d (got row %0d first %0d last %0d)",
          cur_cmd, cur_i, cur_j, cur_k, cur_r, row.row, row.first, row.last);
      end
      errors++;
    end
    rows_checked++;

    // Next position in loop order
    cur_r++;
    if (cur_r == nr) begin
      cur_r = 0;
      cur_k++;
      if (cur_k == int'(c.k)) begin
        cur_k = 0;
        cur_j++;
        if (cur_j == nj) begin
          cur_j = 0;
          cur_i++;
        end
        if (cur_i == ni) begin
          cur_i = 0;
          cur_n_base += int'(g.n);
          cur_seg++;
        end
        if (tile_last || tile_close) begin
          cur_i      = 0;
          cur_j      = 0;
          cur_seg    = 0;
          cur_n_base = 0;
          cur_cmd++;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && abort && abort_row_cycle < 0) begin
      abort_row_cycle = cycle + longint'(ISSUE_TO_ROW);
    end
    if (rst_n && abort_row_cycle >= 0 && cycle >= abort_row_cycle && !abort_snapped) begin
      abort_snapped = 1'b1;
      snap_cmd      = cur_cmd;
      snap_open     = (cur_r != 0 || cur_k != 0);
    end
    if (rst_n && dut.mac_row.valid) begin
      if (rows_checked == 0) begin
        first_row_cycle = cycle;
      end
      last_row_cycle = cycle;
      check_row(dut.mac_row);
    end
  end

  // ==========================================================================
  // Tag events
  // ==========================================================================
  longint stall_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_cycles <= 0;
    end else if (stall) begin
      stall_cycles <= stall_cycles + 1;
    end
  end

  int released     [NUM_TAGS];
  int completed    [NUM_TAGS];
  int num_complete;

  always @(posedge clk) begin
    if (rst_n && release_event.valid) begin
      released[release_event.tag]++;
    end
    if (rst_n && complete_event.valid) begin
      completed[complete_event.tag]++;
      num_complete++;
    end
  end

  // ==========================================================================
  // PPA read port breakdown
  // ==========================================================================
  // With +port_probe, each cycle in which the PPA read port takes no word is
  // counted against the tile in the array, by what held the PPA and the
  // preload in the cycle before, since both register their requests. A
  // request that the port does not take is counted apart. The causes are
  // summed over every tile of a command but its last, whose count runs on
  // to the end of the case.
  localparam int unsigned MAX_TILES = 256;
  localparam int unsigned PPA_WHY = 5;
  localparam int unsigned LOAD_WHY = 6;

  typedef enum int {
    PPA_FLIGHT,
    PPA_AUX_FULL,
    PPA_IN_FULL,
    PPA_NO_STEP,
    PPA_OTHER
  } ppa_why_e;

  typedef enum int {
    LOAD_NO_JOB,
    LOAD_JOBS_FULL,
    LOAD_SLOTS_DRAIN,
    LOAD_SLOTS_LANES,
    LOAD_SLOTS_OTHER,
    LOAD_OTHER
  } load_why_e;

  bit port_probe;
  int probe_tiles;
  int probe_lost;
  int tile_cmd    [MAX_TILES];
  int tile_idle   [MAX_TILES];
  int tile_refused[MAX_TILES];
  int tile_why    [MAX_TILES] [PPA_WHY][LOAD_WHY];
  int ppa_why_r;
  int load_why_r;

  initial begin
    port_probe  = $test$plusargs("port_probe");
    probe_tiles = 0;
    probe_lost  = 0;
  end

  function automatic int ppa_why();
    if (!dut.u_ppa.u_fetch.flight_ok) return PPA_FLIGHT;
    if (dut.u_ppa.u_fetch.load || dut.u_ppa.u_fetch.hdr_mask_r != '0) return PPA_OTHER;
    if (!dut.u_ppa.u_fetch.row_active_r || !dut.u_ppa.u_fetch.step_any) return PPA_NO_STEP;
    if (dut.u_ppa.u_fetch.step_aux) return PPA_AUX_FULL;
    if (dut.u_ppa.u_fetch.step_in) return PPA_IN_FULL;
    return PPA_OTHER;
  endfunction

  // An active job that does not request on a free port has every slot
  // taken. The head row leaves by a write, which needs the drain of the
  // buffer's previous tile and a cycle without a lane write, or by a pass.
  function automatic int load_why();
    if (dut.u_acc.u_load.req_next) return LOAD_OTHER;
    if (dut.u_acc.u_load.req_active_r) begin
      if (!dut.u_acc.u_load.port_free) return LOAD_OTHER;
      if (!dut.u_acc.u_load.job_valid) return LOAD_SLOTS_OTHER;
      if (dut.u_acc.u_load.wr_row_r >=
          dut.u_acc.u_load.i_load.free_rows[dut.u_acc.u_load.job.buf_sel]) begin
        return LOAD_SLOTS_DRAIN;
      end
      if (dut.u_acc.u_load.i_lane_write[dut.u_acc.u_load.job.buf_sel]) return LOAD_SLOTS_LANES;
      return LOAD_SLOTS_OTHER;
    end
    if (dut.u_mpa.u_issue.i_tile_valid && dut.u_mpa.u_issue.i_tile.preload &&
        !dut.u_mpa.u_issue.head_loaded_r && !dut.u_acc.u_load.jobs_room) begin
      return LOAD_JOBS_FULL;
    end
    return LOAD_NO_JOB;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ppa_why_r  = PPA_OTHER;
      load_why_r = LOAD_OTHER;
    end else if (port_probe) begin
      if (dut.mac_row.valid && dut.mac_row.desc_valid && probe_tiles == int'(MAX_TILES)) begin
        probe_lost++;
      end
      if (dut.mac_row.valid && dut.mac_row.desc_valid && probe_tiles < int'(MAX_TILES)) begin
        tile_cmd[probe_tiles]     = int'(dut.mac_row.desc.tag);
        tile_idle[probe_tiles]    = 0;
        tile_refused[probe_tiles] = 0;
        for (int p = 0; p < PPA_WHY; p++) begin
          for (int l = 0; l < LOAD_WHY; l++) tile_why[probe_tiles][p][l] = 0;
        end
        probe_tiles++;
      end
      if (probe_tiles > 0 && !(dut.port_rd_req.valid && dut.port_rd_ready)) begin
        tile_idle[probe_tiles-1]++;
        if (dut.port_rd_req.valid) begin
          tile_refused[probe_tiles-1]++;
        end else begin
          tile_why[probe_tiles-1][ppa_why_r][load_why_r]++;
        end
      end
      ppa_why_r  = ppa_why();
      load_why_r = load_why();
    end
  end

  task automatic print_port_probe();
    string ppa_names [ PPA_WHY];
    string load_names[LOAD_WHY];
    ppa_names  = '{"flight", "aux_full", "in_full", "no_step", "other"};
    load_names = '{"no_job", "jobs_full", "slots_drain", "slots_lanes", "slots_other", "other"};
    if (probe_lost != 0) begin
      $display("ERROR tb_core: %0d tiles beyond the probe's %0d", probe_lost, MAX_TILES);
      errors++;
    end
    for (int n = 0; n < num_accepted; n++) begin
      string line;
      int    last;
      int    refused;
      int    why     [PPA_WHY][LOAD_WHY];
      line    = "";
      last    = -1;
      refused = 0;
      for (int t = 0; t < probe_tiles; t++) begin
        if (tile_cmd[t] == n) begin
          line = {line, $sformatf(" %0d", tile_idle[t])};
          last = t;
        end
      end
      $display("tb_core: cmd %0d PPA read port idle cycles by tile:%s", n, line);
      for (int p = 0; p < PPA_WHY; p++) begin
        for (int l = 0; l < LOAD_WHY; l++) why[p][l] = 0;
      end
      for (int t = 0; t < last; t++) begin
        if (tile_cmd[t] == n) begin
          refused += tile_refused[t];
          for (int p = 0; p < PPA_WHY; p++) begin
            for (int l = 0; l < LOAD_WHY; l++) why[p][l] += tile_why[t][p][l];
          end
        end
      end
      $display("tb_core: cmd %0d idle with a request the port did not take: %0d", n, refused);
      for (int p = 0; p < PPA_WHY; p++) begin
        for (int l = 0; l < LOAD_WHY; l++) begin
          if (why[p][l] != 0) begin
            $display("tb_core: cmd %0d idle with PPA %s and preload %s: %0d", n, ppa_names[p],
                     load_names[l], why[p][l]);
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    longint start;
    errors          = 0;
    num_accepted    = 0;
    tile_last       = 1'b0;
    tile_close      = 1'b0;
    abort_row_cycle = -1;
    abort_snapped   = 1'b0;
    snap_cmd        = 0;
    snap_open       = 1'b0;
    for (int n = 0; n < MAX_CMDS; n++) begin
      rows_after[n]  = 0;
      tiles_after[n] = 0;
      cmd_rows[n]    = 0;
      cmd_first[n]   = 0;
      cmd_last[n]    = 0;
    end
    rows_checked = 0;
    num_complete = 0;
    cur_cmd      = 0;
    cur_seg      = 0;
    cur_n_base   = 0;
    cur_i        = 0;
    cur_j        = 0;
    cur_k        = 0;
    cur_r        = 0;
    next_buf     = 1'b0;
    tile_buf     = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      released[t]  = 0;
      completed[t] = 0;
    end
    for (int a = 0; a < GBUF_WORDS; a++) begin
      mem[a] = '0;
    end
    load_words({case_dir, "/gbuf.hex"}, 1'b1);
    load_words({case_dir, "/expect.hex"}, 1'b0);
    load_cmds({case_dir, "/cmd.hex"});
    if (num_cmds > NUM_TAGS) begin
      $fatal(1, "tb_core: at most %0d commands per case", NUM_TAGS);
    end

    rst_n       = 1'b0;
    issue_valid = 1'b0;
    issue       = '0;
    abort       = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Abort, raised once and held until every accepted command completes
    fork
      if (abort_cycle != 0) begin
        while (cycle < longint'(abort_cycle)) @(posedge clk);
        abort <= 1'b1;
      end
    join_none

    // Commands in order, with random gaps. Under abort the queue is dropped.
    // Valid drops only for a gap, because two assignments to it in one time
    // step left it low in one simulator
    for (int n = 0; n < num_cmds && !abort; n++) begin
      int gap;
      gap = int'($urandom_range(issue_gap_max));
      if (gap != 0) begin
        issue_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      issue_valid <= 1'b1;
      issue.tag   <= tag_t'(n);
      issue.cmd   <= cmds[n];
      @(posedge clk);
      while (!(issue_ready && issue_valid) && !abort) @(posedge clk);
      if (issue_ready && issue_valid) begin
        num_accepted++;
      end
    end
    issue_valid <= 1'b0;

    start = cycle;
    while (num_complete < num_accepted && cycle - start < longint'(timeout_cycles)) begin
      @(posedge clk);
    end
    if (num_complete < num_accepted) begin
      $display("ERROR tb_core: time-out, %0d of %0d commands complete", num_complete, num_accepted);
      errors++;
    end
    // Steps fetched ahead of an abort are still consumed after completion
    start = cycle;
    while ((busy || ppa_busy) && cycle - start < longint'(timeout_cycles)) @(posedge clk);
    repeat (20) @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
    if (abort_cycle == 0 && num_accepted != num_cmds) begin
      $display("ERROR tb_core: only %0d of %0d commands accepted", num_accepted, num_cmds);
      errors++;
    end
    if (abort_cycle != 0 && num_accepted == num_cmds) begin
      $display("ERROR tb_core: abort at cycle %0d came after the last command", abort_cycle);
      errors++;
    end

    // Tag events and results
    for (int n = 0; n < num_accepted; n++) begin
      if (released[n] != 1 || completed[n] != 1) begin
        $display("ERROR tb_core: tag %0d released %0d and completed %0d times", n, released[n],
                 completed[n]);
        errors++;
      end
    end
    if (abort_cycle != 0) begin
      if (!abort_snapped) begin
        $display("ERROR tb_core: the abort never reached the MAC rows");
        errors++;
      end
      for (int n = 0; n < num_accepted; n++) begin
        cmd_mm_t c;
        c = cmd_mm_t'(cmds[n]);
        $display("tb_core: cmd %0d has %0d MAC rows and %0d tile starts after the abort%s", n,
                 rows_after[n], tiles_after[n],
                 (n == snap_cmd && snap_open) ? ", tile in progress" : "");
        if (rows_after[n] > int'(c.k) * BLOCK) begin
          $display("ERROR tb_core: cmd %0d ran %0d MAC rows after the abort, one tile is %0d", n,
                   rows_after[n], int'(c.k) * BLOCK);
          errors++;
        end
      end
    end
    if (cur_cmd != num_accepted || cur_seg != 0 || cur_i != 0 || cur_j != 0 || cur_k != 0 ||
        cur_r != 0) begin
      $display("ERROR tb_core: MAC rows stopped at cmd %0d i %0d j %0d k %0d row %0d", cur_cmd,
               cur_i, cur_j, cur_k, cur_r);
      errors++;
    end
    for (int w = 0; w < expect_addr.size(); w++) begin
      if (mem[expect_addr[w]] !== expect_data[w]) begin
        if (errors < 40) begin
          $display("ERROR tb_core: word %h is %h, expected %h", expect_addr[w],
                   mem[expect_addr[w]], expect_data[w]);
        end
        errors++;
      end
    end
    if (busy || ppa_busy) begin
      $display("ERROR tb_core: core still busy at the end");
      errors++;
    end

    $display("tb_core: %s rows %0d, first row at %0d, last at %0d, rate %0.4f rows a cycle",
             case_dir, rows_checked, first_row_cycle, last_row_cycle,
             real'(rows_checked) / real'(last_row_cycle - first_row_cycle + 1));
    if (check_rate && rows_checked != int'(last_row_cycle - first_row_cycle + 1)) begin
      $display("ERROR tb_core: MAC rows %0d over %0d cycles, one a cycle required", rows_checked,
               last_row_cycle - first_row_cycle + 1);
      errors++;
    end
    // The minimum rate holds for the whole case and for each command
    if (real'(rows_checked) < min_rate * real'(last_row_cycle - first_row_cycle + 1)) begin
      $display("ERROR tb_core: MAC rows %0d over %0d cycles, at least %0.2f a cycle required",
               rows_checked, last_row_cycle - first_row_cycle + 1, min_rate);
      errors++;
    end
    for (int n = 0; n < num_accepted; n++) begin
      longint window;
      window = cmd_last[n] - cmd_first[n] + 1;
      $display("tb_core: cmd %0d rows %0d, first row at %0d, last at %0d, rate %0.4f rows a cycle",
               n, cmd_rows[n], cmd_first[n], cmd_last[n], real'(cmd_rows[n]) / real'(window));
      if (real'(cmd_rows[n]) < min_rate * real'(window)) begin
        $display(
          "ERROR tb_core: cmd %0d has MAC rows %0d over %0d cycles, at least %0.2f a cycle required",
          n, cmd_rows[n], window, min_rate);
        errors++;
      end
    end
    if (port_probe) begin
      print_port_probe();
    end
    $display("tb_core: %0d operand words read, %0.4f a MAC row, %0.4f a cycle of the row window",
             operand_words, real'(operand_words) / real'(rows_checked),
             real'(operand_words) / real'(last_row_cycle - first_row_cycle + 1));
    $display("tb_core: %0d PPA read words, %0.4f a cycle of the row window", ppa_words,
             real'(ppa_words) / real'(last_row_cycle - first_row_cycle + 1));
    $display("tb_core: %0d stall cycles, %0d expected words, %0d errors", stall_cycles,
             expect_addr.size(), errors);
    if (errors != 0) begin
      $fatal(1, "tb_core: FAILED");
    end
    $display("PASS tb_core %s", case_dir);
    $finish;
  end

  // The PPA stalls only while it is busy, so its stall count stays within its
  // busy count
  a_ppa_stall_busy :
  assert property (@(posedge clk) ppa_stall |-> ppa_busy);

  // The cases hold no REDUCE, so the core hands none to the reduction unit
  a_red_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !red_cmd_valid);

  a_no_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req_valid == '0 && !load_valid);

endmodule
