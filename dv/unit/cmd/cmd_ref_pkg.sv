// ============================================================================
// cmd_ref_pkg.sv  Reference command checks and random commands
// ============================================================================
package cmd_ref_pkg;

  import cpr_pkg::*;

  // ==========================================================================
  // Field access by dword, as in the command tables
  // ==========================================================================
  typedef logic [CMD_W-1:0] cmd_t;

  typedef struct {
    bit          malformed;
    bit          unsupported;
    region_set_t rd;
    region_set_t wr;
  } verdict_t;

  function automatic longint unsigned fld(cmd_t c, int dw, int lo, int width);
    longint unsigned v;
    v = 0;
    for (int i = 0; i < width; i++) begin
      v[i] = c[32*dw+lo+i];
    end
    return v;
  endfunction

  function automatic void put(ref cmd_t c, input int dw, input int lo, input int width,
                              input longint unsigned v);
    for (int i = 0; i < width; i++) begin
      c[32*dw+lo+i] = v[i];
    end
  endfunction

  // Bits that the class tables define
  function automatic cmd_t field_mask(int op);
    cmd_t m;
    m = '0;
    put(m, 0, 0, 8, 8'hff);
    case (op)
      1: begin
        put(m, 0, 8, 1, 1);
        put(m, 1, 0, 16, '1);
      end
      8: put(m, 0, 8, 1, 1);
      7: begin
        put(m, 0, 8, 1, 1);
        put(m, 1, 0, 4, '1);
        put(m, 1, 8, 4, '1);
      end
      2: begin
        put(m, 0, 8, 1, 1);
        put(m, 1, 0, 32, '1);
        put(m, 2, 0, 8, '1);
        put(m, 3, 0, 16, '1);
        put(m, 4, 0, 16, '1);
        for (int d = 5; d <= 8; d++) put(m, d, 0, 32, '1);
      end
      3: begin
        put(m, 0, 8, 12, '1);
        put(m, 1, 0, 32, '1);
        for (int d = 2; d <= 6; d++) put(m, d, 0, 32, '1);
        for (int s = 0; s < 3; s++) begin
          put(m, 7 + 2 * s, 0, 15, '1);
          put(m, 7 + 2 * s, 16, 16, '1);
          put(m, 8 + 2 * s, 0, 16, '1);
        end
        for (int d = 13; d <= 15; d++) put(m, d, 0, 32, '1);
      end
      4: begin
        put(m, 0, 8, 8, '1);
        put(m, 1, 0, 32, '1);
        for (int d = 2; d <= 4; d++) put(m, d, 0, 32, '1);
        for (int d = 13; d <= 15; d++) put(m, d, 0, 32, '1);
      end
      5: begin
        put(m, 0, 8, 5, '1);
        put(m, 0, 15, 1, 1);
        put(m, 1, 0, 13, '1);
        put(m, 1, 16, 8, '1);
        put(m, 2, 0, 32, '1);
        put(m, 3, 0, 32, '1);
      end
      6: begin
        put(m, 0, 8, 4, '1);
        put(m, 1, 0, 27, '1);
        put(m, 2, 0, 21, '1);
        for (int d = 3; d <= 5; d++) put(m, d, 0, 32, '1);
      end
      default: ;
    endcase
    return m;
  endfunction

  // ==========================================================================
  // Extent of an operand, tile by tile
  // ==========================================================================
  typedef struct {
    bit          bad;
    region_set_t set;
    longint      lo;
    longint      hi;
  } extent_t;

  function automatic int tile_size(int kind, int rows);
    // kind 0 MXINT8, 1 MXINT4, 2 FI32
    case (kind)
      1: return 1 + (rows + 1) / 2;
      2: return 4 * rows;
      default: return 1 + rows;
    endcase
  endfunction

  // Words of a function's table image: 2^K entries and 2^(A + B) / 4 knot
  // items, BLOCK / 4 items a word (Interface Specification, 5.10.1)
  function automatic int table_words(int func);
    int shape_k[4] = '{2, 2, 3, 4};
    int shape_ab[4] = '{3, 4, 4, 7};
    int items;
    items = (1 << shape_k[func-1]) + (1 << shape_ab[func-1]) / 4;
    return (items + BLOCK / 4 - 1) / (BLOCK / 4);
  endfunction

  function automatic region_set_t range_set(longint lo, longint hi);
    region_set_t s;
    s = '0;
    for (longint r = lo / REGION_WORDS; r <= hi / REGION_WORDS; r++) begin
      s[r] = 1'b1;
    end
    return s;
  endfunction

  // Tiles (g, k) for g over the row groups and k over kcount, each checked
  // against the gbuf size, with the pitch rule for the largest tile held
  function automatic extent_t tensor(longint base, int rows, int kcount, longint pitch_g,
                                     longint pitch_k, int kind);
    extent_t e;
    int      groups;
    longint  lo;
    longint  hi;
    int      largest;
    groups  = (rows + BLOCK - 1) / BLOCK;
    lo      = base;
    hi      = base;
    largest = 0;
    e.bad   = 0;
    for (int g = 0; g < groups; g++) begin
      int r;
      int size;
      r    = (rows - g * BLOCK > BLOCK) ? BLOCK : rows - g * BLOCK;
      size = tile_size(kind, r);
      if (size > largest) largest = size;
      for (int k = 0; k < kcount; k++) begin
        longint first;
        longint last;
        first = base + g * pitch_g + k * pitch_k;
        last  = first + size - 1;
        if (last >= GBUF_WORDS) e.bad = 1;
        if (first < lo) lo = first;
        if (last > hi) hi = last;
      end
    end
    if (groups > 1 && pitch_g < largest) e.bad = 1;
    if (kcount > 1 && pitch_k < largest) e.bad = 1;
    e.set = e.bad ? '0 : range_set(lo, hi);
    e.lo  = lo;
    e.hi  = hi;
    return e;
  endfunction

  // Rows j2 x j1 at base + j2 x s2 + j1 x s1, each size words. The strides
  // are unsigned, so for large counts the last row is the furthest one.
  function automatic extent_t rows2d(longint base, longint c2, longint s2, longint c1, longint s1,
                                     longint size);
    extent_t e;
    longint  hi;
    hi = 0;
    if (c1 * c2 <= 4096) begin
      for (longint j2 = 0; j2 < c2; j2++) begin
        for (longint j1 = 0; j1 < c1; j1++) begin
          longint last;
          last = base + j2 * s2 + j1 * s1 + size - 1;
          if (last > hi) hi = last;
        end
      end
    end else begin
      hi = base + (c2 - 1) * s2 + (c1 - 1) * s1 + size - 1;
    end
    e.bad = hi >= GBUF_WORDS;
    e.set = e.bad ? '0 : range_set(base, hi);
    e.lo  = base;
    e.hi  = hi;
    return e;
  endfunction

  function automatic extent_t span_of(longint lo, longint hi);
    extent_t e;
    e.bad = hi >= GBUF_WORDS;
    e.set = e.bad ? '0 : range_set(lo, hi);
    e.lo  = lo;
    e.hi  = hi;
    return e;
  endfunction

  // Bias or rescale vector, n_count or m_count values by its mode
  function automatic extent_t vector(longint mode, longint arg, int n_count, int m_count);
    extent_t e;
    longint  base;
    int      count;
    e     = '{bad: 0, set: '0, lo: 0, hi: 0};
    base  = arg & 16'hffff;
    count = (mode == 1) ? n_count : m_count;
    if (mode == 1 || mode == 2) e = span_of(base, base + (count + FI32_PER_WORD - 1) / FI32_PER_WORD - 1);
    return e;
  endfunction

  // Combine tensor of MXINT8 tiles on an output grid. Its pitches are those
  // of the output but are checked here too, since a TMATMUL may have no output.
  function automatic extent_t combine_tensor(longint base, int rows, int kcount, longint pitch_g,
                                             longint pitch_k);
    return tensor(base, rows, kcount, pitch_g, pitch_k, 0);
  endfunction

  function automatic bit vec_bad(longint mode, longint arg);
    return (mode == 1 || mode == 2) && ((arg >> 16) != 0 || (arg & 16'hffff) >= GBUF_WORDS);
  endfunction

  // ==========================================================================
  // Reference decoder
  // ==========================================================================
  // Kept out of line, because the simulator would otherwise copy the whole
  // decoder into every caller of the testbenches
  function automatic verdict_t check(cmd_t c, bit first);
    /*verilator no_inline_task*/
    verdict_t v;
    int       op;
    bit       bad;
    bit       unsup;
    extent_t  e;
    op    = int'(fld(c, 0, 0, 8));
    bad   = 0;
    unsup = 0;
    v.rd  = '0;
    v.wr  = '0;
    if (op == 0 || op > 8) begin
      v.malformed   = 1;
      v.unsupported = 0;
      return v;
    end
    if ((c & ~field_mask(op)) != '0) bad = 1;

    case (op)
      1: begin  // JOB
        if (fld(c, 1, 0, 16) == 0 || !first) bad = 1;
      end
      7: begin  // SYNC
        if (fld(c, 0, 8, 1) == 1 && fld(c, 1, 8, 4) != 0) bad = 1;
      end
      2: begin  // DMA
        longint row_bytes;
        longint c1;
        longint c2;
        row_bytes = fld(c, 4, 0, 16);
        c1 = fld(c, 5, 0, 16);
        c2 = fld(c, 5, 16, 16);
        if (row_bytes == 0 || c1 == 0 || c2 == 0) begin
          bad = 1;
        end else begin
          e = rows2d(
            fld(
              c, 3, 0, 16
            ),
            c2,
            fld(
              c, 8, 16, 16
            ),
            c1,
            fld(
              c, 8, 0, 16
            ),
            (row_bytes + WORD_BYTES - 1) / WORD_BYTES
          );
          bad |= e.bad;
          if (fld(c, 0, 8, 1) == 1) v.rd = e.set;
          else v.wr = e.set;
        end
      end
      3: begin  // TMATMUL
        int nseg;
        int init;
        int out_fmt;
        int func;
        int m;
        int k;
        int in0_kind;
        int in1_kind;
        int combine;
        int bias;
        int scale;
        bit rotary;
        nseg     = int'(fld(c, 0, 9, 2)) + 1;
        init     = int'(fld(c, 0, 11, 2));
        // A floating-point operand has the tile of its element width
        in0_kind = int'(fld(c, 0, 13, 1));
        in1_kind = int'(fld(c, 0, 14, 1));
        out_fmt  = int'(fld(c, 0, 15, 2));
        m        = int'(fld(c, 1, 0, 13));
        func     = int'(fld(c, 1, 13, 3));
        k        = int'(fld(c, 1, 16, 8));
        bias     = int'(fld(c, 1, 24, 2));
        scale    = int'(fld(c, 1, 27, 2));
        combine  = int'(fld(c, 1, 29, 2));
        rotary   = 0;
        if (fld(c, 0, 8, 1) >= NUM_CORES) bad = 1;
        if (nseg == 4 || init == 3 || func > 4 || combine == 3) bad = 1;
        if (fld(c, 1, 31, 1) == 1 && combine == 0) bad = 1;
        if (m < 1 || m > 4096 || k < 1 || k > 128) bad = 1;
        for (int s = 0; s < 3; s++) begin
          if (s < nseg) begin
            int n;
            n = int'(fld(c, 7 + 2 * s, 0, 13));
            if (n < 1 || n > 4096) bad = 1;
            if (fld(c, 7 + 2 * s, 14, 1) == 1) begin
              rotary = 1;
              if (fld(c, 7 + 2 * s, 13, 1) == 1 || init != 0) bad = 1;
            end
          end else if (fld(c, 7 + 2 * s, 0, 32) != 0 || fld(c, 8 + 2 * s, 0, 32) != 0) begin
            bad = 1;
          end
        end
        if (rotary && combine != 0) bad = 1;
        if (init != 0 && nseg != 1) bad = 1;
        if (vec_bad(bias, fld(c, 13, 0, 32)) || vec_bad(scale, fld(c, 14, 0, 32))) bad = 1;
        if ((rotary || combine != 0) && fld(c, 15, 0, 16) >= GBUF_WORDS) bad = 1;
        if (rotary && fld(c, 15, 16, 16) >= GBUF_WORDS) bad = 1;
        if (!bad) begin
          e = tensor(fld(c, 2, 0, 16), m, k, fld(c, 3, 0, 16), fld(c, 2, 16, 16), in0_kind);
          bad |= e.bad;
          v.rd |= e.set;
          for (int s = 0; s < nseg && !bad; s++) begin
            int n;
            int streamed;
            int station;
            bit in0_stat;
            n = int'(fld(c, 7 + 2 * s, 0, 13));
            in0_stat = fld(c, 7 + 2 * s, 13, 1) == 1;
            streamed = in0_stat ? n : m;
            station = in0_stat ? m : n;
            e = tensor(fld(c, 7 + 2 * s, 16, 16), n, k, fld(c, 4, 0, 16), fld(c, 3, 16, 16),
                       in1_kind);
            bad |= e.bad;
            v.rd |= e.set;
            // Output tile (i, j): i over streamed groups, j over stationary groups
            if (out_fmt != 2) begin
              e = tensor(
                fld(
                  c, 8 + 2 * s, 0, 16
                ),
                streamed,
                (station + BLOCK - 1) / BLOCK,
                fld(
                  c, 5, 0, 16
                ),
                fld(
                  c, 4, 16, 16
                ),
                out_fmt == 1 ? 2 : 0
              );
              bad |= e.bad;
              v.wr |= e.set;
            end
            if (s == 0 && init == 2) begin
              e = tensor(
                fld(
                  c, 5, 16, 16
                ),
                streamed,
                (station + BLOCK - 1) / BLOCK,
                fld(
                  c, 6, 16, 16
                ),
                fld(
                  c, 6, 0, 16
                ),
                2
              );
              bad |= e.bad;
              v.rd |= e.set;
            end
          end
          if (!bad) begin
            int total_n;
            int rot_n;
            total_n = 0;
            rot_n   = 0;
            for (int s = 0; s < nseg; s++) begin
              int n;
              n = int'(fld(c, 7 + 2 * s, 0, 13));
              total_n += n;
              if (fld(c, 7 + 2 * s, 14, 1) == 1 && n > rot_n) rot_n = n;
            end
            e = vector(bias, fld(c, 13, 0, 32), total_n, m);
            bad |= e.bad;
            v.rd |= e.set;
            e = vector(scale, fld(c, 14, 0, 32), total_n, m);
            bad |= e.bad;
            v.rd |= e.set;
            for (int s = 0; s < nseg && combine != 0; s++) begin
              int n;
              bit in0_stat;
              n = int'(fld(c, 7 + 2 * s, 0, 13));
              in0_stat = fld(c, 7 + 2 * s, 13, 1) == 1;
              e = combine_tensor(fld(c, 15, 0, 16), in0_stat ? n : m,
                                 ((in0_stat ? m : n) + BLOCK - 1) / BLOCK, fld(c, 5, 0, 16),
                                 fld(c, 4, 16, 16));
              bad |= e.bad;
              v.rd |= e.set;
            end
            // cos and sin tables, counted from their bases. Their pitch_g
            // init_b holds a full tile when the rows cross a row group.
            if (rotary) begin
              longint first_group;
              longint last_group;
              first_group = fld(c, 6, 0, 16) / BLOCK;
              last_group  = (fld(c, 6, 0, 16) + m - 1) / BLOCK;
              if (last_group > first_group && fld(c, 6, 16, 16) < BLOCK + 1) bad = 1;
              for (int t = 0; t < 2; t++) begin
                longint base;
                base = fld(c, 15, 16 * t, 16);
                e = span_of(base, base + last_group * fld(c, 6, 16, 16) +
                            ((rot_n + BLOCK - 1) / BLOCK - 1) * (BLOCK + 1) + BLOCK);
                bad |= e.bad;
                v.rd |= e.set;
              end
            end
          end
          v.rd[NUM_REGIONS] = func != 0;
        end
      end
      4: begin  // POST
        int rows;
        int blocks;
        int func;
        int out_fmt;
        int combine;
        rows    = int'(fld(c, 1, 0, 13));
        func    = int'(fld(c, 1, 13, 3));
        blocks  = int'(fld(c, 1, 16, 8));
        out_fmt = int'(fld(c, 0, 12, 2));
        combine = int'(fld(c, 1, 29, 2));
        if (fld(c, 0, 8, 1) >= NUM_CORES || func > 4) bad = 1;
        if (fld(c, 0, 9, 1) == 1) begin
          if (fld(c, 0, 8, 1) != 0 || func == 0 || out_fmt != 2) bad = 1;
          if (!bad) begin
            longint last;
            last = longint'(fld(c, 2, 0, 16)) + table_words(func) - 1;
            if (last >= GBUF_WORDS) bad = 1;
            else v.rd = range_set(fld(c, 2, 0, 16), last);
          end
          v.wr[NUM_REGIONS] = 1;
        end else begin
          if (out_fmt == 2 || combine == 3 || rows < 1 || rows > 4096 || blocks < 1 ||
              blocks > 128)
            bad = 1;
          if (fld(c, 0, 10, 1) == 1 && fld(c, 0, 15, 1) == 1) bad = 1;
          if (fld(c, 1, 31, 1) == 1 && combine == 0) bad = 1;
          if (vec_bad(
              fld(c, 1, 24, 2), fld(c, 13, 0, 32)
            ) || vec_bad(
              fld(c, 1, 27, 2), fld(c, 14, 0, 32)
            ))
            bad = 1;
          if (combine != 0 && fld(c, 15, 0, 16) >= GBUF_WORDS) bad = 1;
          if (!bad) begin
            e = tensor(
              fld(
                c, 2, 0, 16
              ),
              rows,
              blocks,
              fld(
                c, 3, 0, 16
              ),
              fld(
                c, 2, 16, 16
              ),
              fld(
                c, 0, 10, 1) == 1 ? 2 : 0
            );
            bad |= e.bad;
            v.rd = e.set;
            if (out_fmt != 2) begin
              e = tensor(
                fld(
                  c, 4, 0, 16
                ),
                rows,
                blocks,
                fld(
                  c, 4, 16, 16
                ),
                fld(
                  c, 3, 16, 16
                ),
                out_fmt == 1 ? 2 : 0
              );
              bad |= e.bad;
              v.wr = e.set;
            end
            e = vector(fld(c, 1, 24, 2), fld(c, 13, 0, 32), blocks * BLOCK, rows);
            bad |= e.bad;
            v.rd |= e.set;
            e = vector(fld(c, 1, 27, 2), fld(c, 14, 0, 32), blocks * BLOCK, rows);
            bad |= e.bad;
            v.rd |= e.set;
            if (combine != 0) begin
              e = combine_tensor(fld(c, 15, 0, 16), rows, blocks, fld(c, 4, 16, 16),
                                 fld(c, 3, 16, 16));
              bad |= e.bad;
              v.rd |= e.set;
            end
            v.rd[NUM_REGIONS] = func != 0;
          end
        end
      end
      5: begin  // REDUCE
        int rows;
        int blocks;
        rows   = int'(fld(c, 1, 0, 13));
        blocks = int'(fld(c, 1, 16, 8));
        if (fld(c, 0, 8, 1) >= NUM_CORES || fld(c, 0, 9, 2) == 3) bad = 1;
        if (fld(c, 0, 11, 1) == 1 && fld(c, 0, 9, 2) != 0) bad = 1;
        if (fld(c, 0, 11, 1) == 1 && fld(c, 0, 15, 1) == 1) bad = 1;
        if (rows < 1 || rows > 4096 || blocks < 1 || blocks > 128) bad = 1;
        if (!bad) begin
          e = tensor(
            fld(
              c, 2, 0, 16
            ),
            rows,
            blocks,
            fld(
              c, 3, 0, 16
            ),
            fld(
              c, 2, 16, 16
            ),
            fld(
              c, 0, 11, 1) == 1 ? 2 : 0
          );
          bad |= e.bad;
          v.rd = e.set;
          e = rows2d(fld(c, 3, 16, 16), 1, 0, 1, 0, (rows + FI32_PER_WORD - 1) / FI32_PER_WORD);
          bad |= e.bad;
          v.wr = e.set;
        end
      end
      6: begin  // TMU
        int kind;
        int rows;
        int src_row;
        int dst_row;
        longint c1;
        longint c2;
        extent_t src;
        kind    = int'(fld(c, 0, 8, 2));
        src_row = int'(fld(c, 1, 16, 5));
        rows    = int'(fld(c, 1, 21, 6));
        dst_row = int'(fld(c, 2, 16, 5));
        c1      = fld(c, 3, 0, 16);
        c2      = fld(c, 3, 16, 16);
        if (kind == 3 || rows < 1 || rows > BLOCK || c1 == 0 || c2 == 0) bad = 1;
        if (kind != 2 && fld(c, 0, 10, 2) != 0) bad = 1;
        if (kind == 2 && (src_row >= BLOCK || dst_row >= BLOCK)) bad = 1;
        if (kind == 0 && src_row + rows > BLOCK) bad = 1;
        if (kind != 2 && dst_row + rows > BLOCK) bad = 1;
        // Zero fill uses no source field
        if (kind == 1 && (fld(c, 1, 0, 21) != 0 || fld(c, 4, 0, 32) != 0)) bad = 1;
        if (!bad) begin
          if (kind != 1) begin
            src = rows2d(
              fld(
                c, 1, 0, 16
              ),
              c2,
              fld(
                c, 4, 16, 16
              ),
              c1,
              fld(
                c, 4, 0, 16
              ),
              kind == 2 ? src_row + 2 : src_row + rows + 1
            );
            bad |= src.bad;
            v.rd = src.set;
          end
          e = rows2d(
            fld(
              c, 2, 0, 16
            ),
            c2,
            fld(
              c, 5, 16, 16
            ),
            c1,
            fld(
              c, 5, 0, 16
            ),
            kind == 2 ? rows + 1 : dst_row + rows + 1
          );
          bad |= e.bad;
          v.wr = e.set;
          if (kind == 2) v.rd |= e.set;
          // Source and destination word ranges must not meet
          if (kind != 1 && !bad && src.lo <= e.hi && e.lo <= src.hi) bad = 1;
        end
      end
      default: ;  // FENCE
    endcase
    v.malformed   = bad;
    v.unsupported = !bad && unsup;
    return v;
  endfunction

endpackage
