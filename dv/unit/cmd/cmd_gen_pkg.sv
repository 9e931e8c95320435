// ============================================================================
// cmd_gen_pkg.sv  Random commands for the decoder and issue tests
// ============================================================================
package cmd_gen_pkg;

  import cpr_pkg::*;
  import cmd_ref_pkg::*;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Mostly small values, sometimes the whole field
  function automatic int unsigned size_value(int unsigned typical, int unsigned field_max);
    if (chance(3)) return pick(0, field_max);
    return pick(1, typical);
  endfunction

  function automatic int unsigned base_value();
    if (chance(5)) return pick(0, 65535);
    return pick(0, GBUF_WORDS / 2);
  endfunction

  // Pitch of tiles of a given size: exact, a little larger, or random
  function automatic int unsigned pitch_value(int unsigned size);
    if (chance(8)) return pick(0, size + 2);
    if (chance(2)) return pick(0, 65535);
    return size + pick(0, 2);
  endfunction

  // ==========================================================================
  // Classes
  // ==========================================================================
  function automatic cmd_t gen_job(int unsigned length);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h01);
    put(c, 0, 8, 1, $urandom % 2);
    put(c, 1, 0, 16, length);
    return c;
  endfunction

  function automatic cmd_t gen_fence(bit irq);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h08);
    put(c, 0, 8, 1, irq);
    return c;
  endfunction

  function automatic cmd_t gen_sync();
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h07);
    put(c, 0, 8, 1, $urandom % 2);
    put(c, 1, 0, 4, $urandom);
    if (chance(50)) put(c, 1, 8, 4, $urandom);
    return c;
  endfunction

  function automatic cmd_t gen_dma(bit store);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h02);
    put(c, 0, 8, 1, store);
    put(c, 1, 0, 32, $urandom);
    put(c, 2, 0, 8, $urandom);
    put(c, 3, 0, 16, base_value());
    put(c, 4, 0, 16, size_value(4 * WORD_BYTES, 65535));
    put(c, 5, 0, 16, size_value(4, 65535));
    put(c, 5, 16, 16, size_value(3, 65535));
    put(c, 6, 0, 32, $urandom);
    put(c, 7, 0, 32, $urandom);
    put(c, 8, 0, 16, chance(5) ? pick(0, 65535) : pick(0, 40));
    put(c, 8, 16, 16, chance(5) ? pick(0, 65535) : pick(0, 200));
    return c;
  endfunction

  // A TMATMUL that is mostly well formed and mostly supported, kept out of
  // line like the reference decoder
  function automatic cmd_t gen_tmatmul();
    /*verilator no_inline_task*/
    cmd_t        c;
    int unsigned m;
    int unsigned k;
    int unsigned nseg;
    int unsigned in0_kind;
    int unsigned in1_kind;
    int unsigned out_fmt;
    c        = '0;
    m        = size_value(3 * BLOCK, 8191);
    k        = size_value(4, 255);
    nseg     = chance(80) ? 1 : pick(1, 4);
    in0_kind = $urandom % 2;
    in1_kind = $urandom % 2;
    out_fmt  = pick(0, 3);
    put(c, 0, 0, 8, 8'h03);
    put(c, 0, 8, 1, chance(90) ? pick(0, NUM_CORES - 1) : 1);
    put(c, 0, 9, 2, nseg - 1);
    put(c, 0, 11, 2, chance(85) ? 0 : pick(1, 3));
    put(c, 0, 13, 1, in0_kind);
    put(c, 0, 14, 1, in1_kind);
    put(c, 0, 15, 2, out_fmt);
    put(c, 0, 17, 1, $urandom % 2);
    put(c, 0, 18, 2, $urandom);
    put(c, 1, 0, 13, m);
    put(c, 1, 13, 3, chance(90) ? 0 : pick(1, 7));
    put(c, 1, 16, 8, k);
    if (chance(10)) put(c, 1, 24, 8, $urandom);
    else if (chance(5)) put(c, 1, 31, 1, 1);
    put(c, 2, 0, 16, base_value());
    put(c, 2, 16, 16, pitch_value(tile_size(in0_kind, (m < BLOCK) ? m : BLOCK)));
    put(c, 3, 0, 16, pitch_value(k * tile_size(in0_kind, BLOCK)));
    put(c, 3, 16, 16, pitch_value(tile_size(in1_kind, BLOCK)));
    put(c, 4, 0, 16, pitch_value(k * tile_size(in1_kind, BLOCK)));
    put(c, 4, 16, 16, pitch_value(tile_size((out_fmt == 1) ? 2 : 0, BLOCK)));
    put(c, 5, 0, 16, pitch_value(8 * tile_size((out_fmt == 1) ? 2 : 0, BLOCK)));
    put(c, 5, 16, 16, base_value());
    put(c, 6, 0, 16, pitch_value(tile_size(2, BLOCK)));
    put(c, 6, 16, 16, pitch_value(8 * tile_size(2, BLOCK)));
    for (int s = 0; s < 3; s++) begin
      if (s < int'(nseg) || chance(3)) begin
        put(c, 7 + 2 * s, 0, 13, size_value(3 * BLOCK, 8191));
        put(c, 7 + 2 * s, 13, 1, $urandom % 2);
        put(c, 7 + 2 * s, 14, 1, chance(10));
        put(c, 7 + 2 * s, 16, 16, base_value());
        put(c, 8 + 2 * s, 0, 16, base_value());
      end
    end
    if (chance(20)) begin
      put(c, 13, 0, 32, chance(50) ? $urandom : base_value());
      put(c, 14, 0, 32, chance(50) ? $urandom : base_value());
      put(c, 15, 0, 16, base_value());
      put(c, 15, 16, 16, base_value());
    end
    return c;
  endfunction

  function automatic cmd_t gen_post();
    cmd_t        c;
    int unsigned rows;
    int unsigned blocks;
    int unsigned in_kind;
    int unsigned out_fmt;
    c = '0;
    rows    = size_value(3 * BLOCK, 8191);
    blocks  = size_value(4, 255);
    in_kind = ($urandom % 2) * 2;
    out_fmt = pick(0, 3);
    put(c, 0, 0, 8, 8'h04);
    put(c, 0, 8, 1, chance(90) ? pick(0, NUM_CORES - 1) : 1);
    put(c, 0, 9, 1, chance(20));
    put(c, 0, 10, 1, in_kind / 2);
    put(c, 0, 11, 1, $urandom % 2);
    put(c, 0, 12, 2, out_fmt);
    put(c, 0, 14, 1, $urandom % 2);
    // MXFP8 input mostly in place of MXINT8, sometimes with in_fi32 too
    put(c, 0, 15, 1, (in_kind == 0) ? chance(40) : chance(15));
    put(c, 1, 0, 13, rows);
    put(c, 1, 13, 3, pick(0, 5));
    put(c, 1, 16, 8, blocks);
    if (chance(20)) put(c, 1, 24, 8, $urandom);
    else if (chance(5)) put(c, 1, 31, 1, 1);
    put(c, 2, 0, 16, base_value());
    put(c, 2, 16, 16, pitch_value(tile_size(in_kind, (rows < BLOCK) ? rows : BLOCK)));
    put(c, 3, 0, 16, pitch_value(blocks * tile_size(in_kind, BLOCK)));
    put(c, 3, 16, 16, pitch_value(tile_size((out_fmt == 1) ? 2 : 0, (rows < BLOCK) ? rows : BLOCK)
        ));
    put(c, 4, 0, 16, base_value());
    put(c, 4, 16, 16, pitch_value(blocks * tile_size((out_fmt == 1) ? 2 : 0, BLOCK)));
    if (chance(20)) begin
      put(c, 13, 0, 32, chance(50) ? $urandom : base_value());
      put(c, 14, 0, 32, chance(50) ? $urandom : base_value());
      put(c, 15, 0, 32, $urandom);
    end
    return c;
  endfunction

  function automatic cmd_t gen_reduce();
    cmd_t        c;
    int unsigned rows;
    int unsigned blocks;
    int unsigned in_kind;
    c = '0;
    rows    = size_value(3 * BLOCK, 8191);
    blocks  = size_value(4, 255);
    in_kind = ($urandom % 2) * 2;
    put(c, 0, 0, 8, 8'h05);
    put(c, 0, 8, 1, chance(90) ? pick(0, NUM_CORES - 1) : 1);
    put(c, 0, 9, 2, chance(95) ? pick(0, 2) : 3);
    put(c, 0, 11, 1, in_kind / 2);
    put(c, 0, 12, 1, $urandom % 2);
    put(c, 0, 15, 1, (in_kind == 0) ? chance(40) : chance(15));
    put(c, 1, 0, 13, rows);
    put(c, 1, 16, 8, blocks);
    put(c, 2, 0, 16, base_value());
    put(c, 2, 16, 16, pitch_value(tile_size(in_kind, (rows < BLOCK) ? rows : BLOCK)));
    put(c, 3, 0, 16, pitch_value(blocks * tile_size(in_kind, BLOCK)));
    put(c, 3, 16, 16, base_value());
    return c;
  endfunction

  function automatic cmd_t gen_tmu();
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h06);
    put(c, 0, 8, 2, chance(95) ? pick(0, 2) : 3);
    put(c, 0, 10, 1, chance(30));
    put(c, 0, 11, 1, chance(30));
    put(c, 1, 0, 16, base_value());
    put(c, 1, 16, 5, pick(0, BLOCK - 1));
    put(c, 1, 21, 6, size_value(BLOCK / 2, 63));
    put(c, 2, 0, 16, base_value());
    put(c, 2, 16, 5, pick(0, BLOCK / 2));
    put(c, 3, 0, 16, size_value(4, 65535));
    put(c, 3, 16, 16, size_value(3, 65535));
    put(c, 4, 0, 32, {16'(pick(0, 200)), 16'(pick(0, 40))});
    put(c, 5, 0, 32, {16'(pick(0, 200)), 16'(pick(0, 40))});
    // Zero fill mostly with its unused source fields clear
    if (fld(c, 0, 8, 2) == 1 && chance(80)) begin
      put(c, 1, 0, 21, 0);
      put(c, 4, 0, 32, 0);
    end
    return c;
  endfunction

  // ==========================================================================
  // Directed floating-point cases
  // ==========================================================================
  // Each case carries the verdict that the command tables give it, so that
  // the reference checks are tested along with the decoder. Cases read from
  // the model's file also carry its region sets.
  typedef struct {
    cmd_t        cmd;
    bit          malformed;
    string       name;
    bit          from_model;
    int          model_index;
    bit          unsupported;
    region_set_t rd;
    region_set_t wr;
  } directed_t;

  localparam int unsigned MX8_TILE = BLOCK + 1;
  localparam int unsigned MX4_TILE = 1 + BLOCK / 2;
  localparam int unsigned FI32_TILE = 4 * BLOCK;
  localparam int unsigned OUT_BASE = GBUF_WORDS / 4;
  localparam int unsigned AUX_BASE = GBUF_WORDS / 2;

  // One group of BLOCK streamed rows against two stationary groups, K = 2
  function automatic cmd_t base_tmatmul();
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h03);
    put(c, 1, 0, 13, BLOCK);
    put(c, 1, 16, 8, 2);
    put(c, 2, 16, 16, MX8_TILE);
    put(c, 3, 0, 16, 2 * MX8_TILE);
    put(c, 3, 16, 16, MX8_TILE);
    put(c, 4, 0, 16, 2 * MX8_TILE);
    put(c, 4, 16, 16, MX8_TILE);
    put(c, 5, 0, 16, 2 * MX8_TILE);
    put(c, 7, 0, 13, 2 * BLOCK);
    put(c, 7, 16, 16, 4 * MX8_TILE);
    put(c, 8, 0, 16, OUT_BASE);
    put(c, 15, 0, 16, AUX_BASE);
    return c;
  endfunction

  // BLOCK rows of two blocks, MXINT8 in and out
  function automatic cmd_t base_post();
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h04);
    put(c, 1, 0, 13, BLOCK);
    put(c, 1, 16, 8, 2);
    put(c, 2, 16, 16, MX8_TILE);
    put(c, 3, 0, 16, 2 * MX8_TILE);
    put(c, 3, 16, 16, MX8_TILE);
    put(c, 4, 0, 16, OUT_BASE);
    put(c, 4, 16, 16, 2 * MX8_TILE);
    put(c, 15, 0, 16, AUX_BASE);
    return c;
  endfunction

  function automatic cmd_t base_table_load();
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h04);
    put(c, 0, 9, 1, 1);
    put(c, 0, 12, 2, 2);
    put(c, 1, 13, 3, 1);
    return c;
  endfunction

  // Row sum of BLOCK rows of two MXINT8 blocks
  function automatic cmd_t base_reduce();
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h05);
    put(c, 0, 9, 2, 1);
    put(c, 1, 0, 13, BLOCK);
    put(c, 1, 16, 8, 2);
    put(c, 2, 16, 16, MX8_TILE);
    put(c, 3, 0, 16, 2 * MX8_TILE);
    put(c, 3, 16, 16, OUT_BASE);
    return c;
  endfunction

  // One move of all rows of a tile
  function automatic cmd_t base_tmu(int unsigned kind);
    cmd_t c;
    c = '0;
    put(c, 0, 0, 8, 8'h06);
    put(c, 0, 8, 2, kind);
    put(c, 1, 21, 6, BLOCK);
    put(c, 2, 0, 16, OUT_BASE);
    put(c, 3, 0, 16, 1);
    put(c, 3, 16, 16, 1);
    return c;
  endfunction

  function automatic void add_case(ref directed_t cases[$], input cmd_t c, input bit malformed,
                                   input string name);
    directed_t d;
    d.cmd         = c;
    d.malformed   = malformed;
    d.name        = name;
    d.from_model  = 0;
    d.model_index = -1;
    d.unsupported = 0;
    d.rd          = '0;
    d.wr          = '0;
    cases.push_back(d);
  endfunction

  function automatic void fp_directed(ref directed_t cases[$]);
    cmd_t c;

    // TMATMUL operand formats, each pair on either operand
    for (int fp0 = 0; fp0 < 2; fp0++) begin
      for (int fp1 = 0; fp1 < 2; fp1++) begin
        c = base_tmatmul();
        put(c, 0, 18, 1, fp0);
        put(c, 0, 19, 1, fp1);
        add_case(cases, c, 0, $sformatf("tmatmul in0_fp %0d in1_fp %0d", fp0, fp1));
      end
    end

    // MXFP4 takes the tile of MXINT4, MXFP8 that of MXINT8
    c = base_tmatmul();
    put(c, 0, 13, 1, 1);
    put(c, 0, 18, 1, 1);
    put(c, 2, 16, 16, MX4_TILE);
    add_case(cases, c, 0, "tmatmul in0 mxfp4 at the mxint4 pitch");
    put(c, 2, 16, 16, MX4_TILE - 1);
    add_case(cases, c, 1, "tmatmul in0 mxfp4 below the mxint4 pitch");
    c = base_tmatmul();
    put(c, 0, 18, 1, 1);
    put(c, 2, 16, 16, MX8_TILE - 1);
    add_case(cases, c, 1, "tmatmul in0 mxfp8 below the mxint8 pitch");
    c = base_tmatmul();
    put(c, 0, 14, 1, 1);
    put(c, 0, 19, 1, 1);
    put(c, 3, 16, 16, MX4_TILE);
    put(c, 4, 0, 16, 2 * MX4_TILE);
    add_case(cases, c, 0, "tmatmul in1 mxfp4 at the mxint4 pitches");
    put(c, 4, 0, 16, MX4_TILE - 1);
    add_case(cases, c, 1, "tmatmul in1 mxfp4 below the mxint4 pitch_g");
    c = base_tmatmul();
    put(c, 0, 19, 1, 1);
    put(c, 3, 16, 16, MX4_TILE);
    add_case(cases, c, 1, "tmatmul in1 mxfp8 at the mxint4 pitch_k");

    // MXFP8 output: the MXINT8 tile, masked or not, up to the last word
    c = base_tmatmul();
    put(c, 0, 15, 2, 3);
    add_case(cases, c, 0, "tmatmul out mxfp8");
    put(c, 0, 17, 1, 1);
    add_case(cases, c, 0, "tmatmul out mxfp8 masked");
    put(c, 4, 16, 16, MX8_TILE - 1);
    add_case(cases, c, 1, "tmatmul out mxfp8 below the mxint8 pitch_k");
    c = base_tmatmul();
    put(c, 0, 15, 2, 3);
    put(c, 8, 0, 16, GBUF_WORDS - 2 * MX8_TILE);
    add_case(cases, c, 0, "tmatmul out mxfp8 ending on the last word");
    put(c, 8, 0, 16, GBUF_WORDS - 2 * MX8_TILE + 1);
    add_case(cases, c, 1, "tmatmul out mxfp8 one word beyond the gbuf");

    // comb_fp8 needs a combine
    for (int comb = 0; comb < 3; comb++) begin
      c = base_tmatmul();
      put(c, 1, 29, 2, comb);
      put(c, 1, 31, 1, 1);
      add_case(cases, c, comb == 0, $sformatf("tmatmul comb_fp8 combine %0d", comb));
    end
    c = base_tmatmul();
    put(c, 0, 15, 2, 3);
    put(c, 0, 18, 2, 3);
    put(c, 1, 29, 3, 3'b101);
    add_case(cases, c, 0, "tmatmul all floating point, multiply by mxfp8");

    // POST: MXFP8 input and output, and the two new checks
    c = base_post();
    put(c, 0, 15, 1, 1);
    add_case(cases, c, 0, "post in_fp8");
    put(c, 0, 11, 1, 1);
    add_case(cases, c, 0, "post in_fp8 masked");
    put(c, 2, 16, 16, MX8_TILE - 1);
    add_case(cases, c, 1, "post in_fp8 below the mxint8 pitch_k");
    c = base_post();
    put(c, 0, 10, 1, 1);
    put(c, 2, 16, 16, FI32_TILE);
    put(c, 3, 0, 16, 2 * FI32_TILE);
    add_case(cases, c, 0, "post in_fi32");
    put(c, 0, 15, 1, 1);
    add_case(cases, c, 1, "post in_fi32 and in_fp8");
    put(c, 0, 15, 1, 0);
    put(c, 0, 12, 2, 3);
    add_case(cases, c, 0, "post in_fi32 out mxfp8");
    c = base_post();
    put(c, 0, 12, 2, 3);
    add_case(cases, c, 0, "post out mxfp8");
    put(c, 3, 16, 16, MX8_TILE - 1);
    add_case(cases, c, 1, "post out mxfp8 below the mxint8 pitch_k");
    for (int comb = 0; comb < 3; comb++) begin
      c = base_post();
      put(c, 1, 29, 2, comb);
      put(c, 1, 31, 1, 1);
      add_case(cases, c, comb == 0, $sformatf("post comb_fp8 combine %0d", comb));
    end

    // A table load checks neither rule, but still its out_fmt
    c = base_table_load();
    add_case(cases, c, 0, "table load");
    put(c, 0, 10, 1, 1);
    put(c, 0, 15, 1, 1);
    add_case(cases, c, 0, "table load with in_fi32 and in_fp8");
    c = base_table_load();
    put(c, 1, 31, 1, 1);
    add_case(cases, c, 0, "table load with comb_fp8 and combine 0");
    c = base_table_load();
    put(c, 0, 12, 2, 3);
    add_case(cases, c, 1, "table load with out mxfp8");

    // REDUCE: MXFP8 for every kind, never with FI32
    for (int kind = 0; kind < 3; kind++) begin
      c = base_reduce();
      put(c, 0, 9, 2, kind);
      put(c, 0, 15, 1, 1);
      add_case(cases, c, 0, $sformatf("reduce kind %0d in_fp8", kind));
    end
    c = base_reduce();
    put(c, 0, 12, 1, 1);
    put(c, 0, 15, 1, 1);
    add_case(cases, c, 0, "reduce in_fp8 masked");
    put(c, 2, 16, 16, MX8_TILE - 1);
    add_case(cases, c, 1, "reduce in_fp8 below the mxint8 pitch_k");
    c = base_reduce();
    put(c, 0, 9, 2, 0);
    put(c, 0, 11, 1, 1);
    put(c, 2, 16, 16, FI32_TILE);
    put(c, 3, 0, 16, 2 * FI32_TILE);
    add_case(cases, c, 0, "reduce max in_fi32");
    put(c, 0, 15, 1, 1);
    add_case(cases, c, 1, "reduce max in_fi32 and in_fp8");

    // TMU: the format bits belong to V append alone
    for (int kind = 0; kind < 3; kind++) begin
      for (int fmt = 0; fmt < 4; fmt++) begin
        c = base_tmu(kind);
        if (kind == 2) put(c, 1, 21, 6, 1);
        put(c, 0, 10, 2, fmt);
        add_case(cases, c, kind != 2 && fmt != 0,
                 $sformatf("tmu kind %0d src_fp8 %0d dst_fp8 %0d", kind, fmt % 2, fmt / 2));
      end
    end
  endfunction

  // Any class, with an occasional flipped bit outside the opcode
  function automatic cmd_t gen_any(output bit first);
    cmd_t c;
    int   cls;
    cls   = pick(0, 11);
    first = 0;
    case (cls)
      0: begin
        c = gen_job(chance(5) ? 0 : pick(1, 65535));
        first = chance(90);
      end
      1: c = gen_fence($urandom % 2);
      2: c = gen_sync();
      3, 4: c = gen_dma($urandom % 2);
      5, 6, 7: c = gen_tmatmul();
      8: c = gen_post();
      9: c = gen_reduce();
      10: c = gen_tmu();
      default: begin
        c = '0;
        for (int d = 0; d < CMD_W / 32; d++) put(c, d, 0, 32, chance(50) ? $urandom : 0);
        put(c, 0, 0, 8, chance(30) ? 0 : pick(9, 255));
      end
    endcase
    if (chance(15)) begin
      int bit_index;
      bit_index = pick(8, CMD_W - 1);
      c[bit_index] = ~c[bit_index];
    end
    return c;
  endfunction

endpackage
