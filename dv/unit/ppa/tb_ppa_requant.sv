// ============================================================================
// tb_ppa_requant.sv  PPA requantizer against model rows
// ============================================================================
module tb_ppa_requant;
  import cpr_pkg::*;
  import cpr_core_pkg::*;

  localparam int unsigned MAX_ROWS = 8192;
  localparam int unsigned FLAG_W = 4;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned CYCLE_LIMIT = 200000;
  localparam int unsigned TILE_STRIDE = 64;

  typedef struct packed {
    logic [FLAG_W-1:0] fmt;
    logic [FLAG_W-1:0] masked;
    logic [FLAG_W-1:0] last;
    fi32_t [BLOCK-1:0] values;
    bexp_t             exp;
    word_t             word;
  } row_vec_t;

  typedef struct packed {
    gaddr_t addr;
    word_t  word;
    logic   tile_last;
    word_t  exp_word;
    tag_t   tag;
    logic   last_tile;
  } expect_t;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Requantizer
  // ==========================================================================
  logic       rst_n;
  logic       valid;
  acc_drain_t beat;
  logic       row_valid;
  gaddr_t     row_addr;
  word_t      row_word;
  logic       exp_valid;
  gaddr_t     exp_addr;
  word_t      exp_word;
  logic       tile_end;
  tag_t       tag;
  logic       last_tile;
  logic       busy;

  cpr_ppa_requant u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (valid),
      .i_beat     (beat),
      .o_row_valid(row_valid),
      .o_row_addr (row_addr),
      .o_row_word (row_word),
      .o_exp_valid(exp_valid),
      .o_exp_addr (exp_addr),
      .o_exp_word (exp_word),
      .o_tile_end (tile_end),
      .o_tag      (tag),
      .o_last_tile(last_tile),
      .o_busy     (busy)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  row_vec_t rows          [MAX_ROWS];
  expect_t  queue         [       $];
  int       errors;
  int       checked;
  int       fp8_rows;
  int       tiles_checked;

  task automatic fail(string text);
    errors++;
    $display("ERROR %s", text);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    if (rst_n && row_valid) begin
      expect_t want;
      if (queue.size() == 0) begin
        fail("row word without a row");
      end else begin
        want = queue.pop_front();
        checked++;
        if (row_addr != want.addr || row_word != want.word) begin
          fail($sformatf(
               "row at %0h: got %0h %h, want %0h %h",
               want.addr,
               row_addr,
               row_word,
               want.addr,
               want.word
               ));
        end
        if (tag != want.tag || last_tile != want.last_tile) begin
          fail($sformatf("row at %0h: tag or last tile differs", want.addr));
        end
        if (exp_valid != want.tile_last || tile_end != want.tile_last) begin
          fail($sformatf(
               "row at %0h: exponent word valid %0b, want %0b", want.addr, exp_valid, want.tile_last
               ));
        end else if (want.tile_last) begin
          tiles_checked++;
          if (exp_word != want.exp_word) begin
            fail($sformatf("exponent word: got %h, want %h", exp_word, want.exp_word));
          end
        end
      end
    end else if (rst_n && exp_valid) begin
      fail("exponent word without a row");
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic idle_cycle();
    valid = 1'b0;
    @(negedge clk);
  endtask

  initial begin
    string               dir;
    int                  count;
    int                  first;
    int                  tile_rows;
    int                  tile_index;
    word_t               tile_exp;
    gaddr_t              base;
    tag_t                tile_tag;
    logic                tile_final;
    logic   [FLAG_W-1:0] mode;

    if (!$value$plusargs("case=%s", dir)) $fatal(1, "+case=<directory> is missing");
    // Rows past the end of the file keep a masked field no row has
    for (int n = 0; n < MAX_ROWS; n++) rows[n] = '1;
    $readmemh($sformatf("%s/rows_%0d.hex", dir, BLOCK), rows);
    count = 0;
    while (count < MAX_ROWS && rows[count].masked != '1) count++;
    if (count == 0) $fatal(1, "no rows in %s/rows_%0d.hex", dir, BLOCK);

    errors        = 0;
    checked       = 0;
    fp8_rows      = 0;
    tiles_checked = 0;
    rst_n         = 1'b0;
    valid         = 1'b0;
    beat          = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    first      = 0;
    tile_index = 0;
    mode       = rows[0].fmt;
    while (first < count) begin
      // One tile: rows up to and including the one marked last
      tile_rows = 1;
      while (!rows[first+tile_rows-1].last[0]) tile_rows++;
      if (tile_rows > BLOCK) $fatal(1, "tile of %0d rows at row %0d", tile_rows, first);
      base       = gaddr_t'(tile_index * TILE_STRIDE);
      tile_tag   = tag_t'($urandom);
      tile_final = 1'($urandom);

      // A change of format waits for an empty pipeline, as the PPA does
      if (rows[first].fmt != mode) begin
        while (busy) idle_cycle();
        mode = rows[first].fmt;
      end

      tile_exp = {BLOCK{BLOCK_EXP_EMPTY}};
      for (int r = 0; r < tile_rows; r++) begin
        row_vec_t vec;
        vec = rows[first+r];
        if (vec.fmt == FLAG_W'(OUT_MXFP8)) fp8_rows++;
        tile_exp[r*EXP_W+:EXP_W] = vec.exp;
        queue.push_back('{addr: base + gaddr_t'(1) + gaddr_t'(r), word: vec.word,
                        tile_last: (r == tile_rows - 1), exp_word: tile_exp, tag: tile_tag,
                        last_tile: tile_final});

        for (int b = 0; b < DRAIN_BEATS; b++) begin
          if ($urandom_range(3) == 0) begin
            repeat ($urandom_range(2)) idle_cycle();
          end
          valid               = 1'b1;
          beat                = '0;
          beat.valid          = 1'b1;
          beat.row            = row_idx_t'(r);
          beat.beat           = DRAIN_BEAT_W'(b);
          beat.last           = (r == tile_rows - 1);
          beat.desc.fmt       = out_fmt_e'(vec.fmt[1:0]);
          beat.desc.masked    = vec.masked[0];
          beat.desc.out_addr  = base;
          beat.desc.tag       = tile_tag;
          beat.desc.last_tile = tile_final;
          for (int i = 0; i < DRAIN_LANES; i++) begin
            beat.value[i] = vec.values[b*DRAIN_LANES+i];
          end
          @(negedge clk);
        end
      end
      valid = 1'b0;
      first += tile_rows;
      tile_index++;
    end

    for (int c = 0; c < CYCLE_LIMIT && (busy || queue.size() != 0); c++) idle_cycle();
    repeat (4) idle_cycle();

    if (queue.size() != 0) fail($sformatf("%0d rows never written", queue.size()));
    if (checked != count) fail($sformatf("%0d rows checked of %0d", checked, count));
    if (fp8_rows == 0 || fp8_rows == count) fail("the rows do not hold both formats");
    if (errors == 0) begin
      $display("PASS tb_ppa_requant: %0d rows (%0d MXFP8), %0d tiles at BLOCK = %0d", checked,
               fp8_rows, tiles_checked, BLOCK);
    end else begin
      $display("FAIL tb_ppa_requant: %0d errors", errors);
    end
    $finish;
  end

endmodule
