// ============================================================================
// tmu_ref_pkg.sv  Reference tensor unit moves from the number rules
// ============================================================================

// Model code computes in int and longint
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tmu_ref_pkg;

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;

  typedef struct {
    int e;
    int f;
  } ref_fi32_t;

  localparam int F_MAX = (1 << 23) - 1;
  localparam int F_MIN = -(1 << 23);

  // ==========================================================================
  // Rounding helpers
  // ==========================================================================
  // v / 2^sh rounded to nearest, ties to even, for sh >= 0
  function automatic longint round_shift(longint v, int sh);
    longint q;
    longint r;
    longint half;
    if (sh == 0) return v;
    if (sh > 62) return 0;
    q    = v >>> sh;
    r    = v - (q <<< sh);
    half = longint'(1) <<< (sh - 1);
    if (r > half || (r == half && (q & 1) != 0)) q = q + 1;
    return q;
  endfunction

  function automatic bit fits24(longint v);
    return v >= F_MIN && v <= F_MAX;
  endfunction

  // ==========================================================================
  // FI32 rounding of the exact value m x 2^E (Number Formats, 3.2)
  // ==========================================================================
  function automatic ref_fi32_t to_fi32(int m, int e);
    ref_fi32_t r;
    longint    q;
    if (m == 0) begin
      r.e = 0;
      r.f = 0;
      return r;
    end
    // Smallest exponent of at least -128 at which the rounded quotient fits
    for (int x = -128; x <= 127; x++) begin
      int sh;
      sh = e - x;
      if (sh > 40) continue;
      q = (sh >= 0) ? (longint'(m) <<< sh) : round_shift(longint'(m), -sh);
      if (fits24(q)) begin
        r.e = x;
        r.f = int'(q);
        // A quotient of -2^22 is written as -2^23 one exponent lower
        if (r.f == -(1 << 22) && r.e > -128) begin
          r.f = F_MIN;
          r.e = r.e - 1;
        end
        if (r.f == 0) begin
          r.e = 0;
        end
        return r;
      end
    end
    // Beyond the range: symmetric saturation
    r.e = 127;
    r.f = (m > 0) ? F_MAX : -F_MAX;
    return r;
  endfunction

  // ==========================================================================
  // Requantization of one block, not masked (Number Formats, 3.3)
  // ==========================================================================
  function automatic void requant(input ref_fi32_t v[], output int elems[], output int block_exp);
    int  emax;
    bit  any;
    elems = new[v.size()];
    any   = 0;
    emax  = -1000;
    foreach (v[i]) begin
      bit is_mask;
      is_mask = (v[i].e == 127 && v[i].f == F_MIN);
      if (v[i].f != 0 && !is_mask) begin
        any = 1;
        if (v[i].e > emax) emax = v[i].e;
      end
    end
    if (!any) begin
      block_exp = -128;
      foreach (v[i]) elems[i] = (v[i].e == 127 && v[i].f == F_MIN) ? -128 : 0;
      return;
    end
    block_exp = (emax + 16 > 127) ? 127 : emax + 16;
    foreach (v[i]) begin
      longint m;
      int     k;
      if (v[i].e == 127 && v[i].f == F_MIN) begin
        elems[i] = -128;
        continue;
      end
      k = v[i].e - block_exp;
      m = (k >= 0) ? (longint'(v[i].f) <<< k) : round_shift(longint'(v[i].f), -k);
      if (m > 127) m = 127;
      if (m < -128) m = -128;
      elems[i] = int'(m);
    end
  endfunction

  // ==========================================================================
  // E4M3 elements (Number Formats, 3.4 and 3.5)
  // ==========================================================================
  localparam int E4M3_TOP = 448 * 512;

  function automatic int bit_length(longint v);
    int n;
    n = 0;
    while (v != 0) begin
      v = v >> 1;
      n++;
    end
    return n;
  endfunction

  // Element value in steps of 2^-9; 0x7F reads as 448 and 0xFF as -448
  function automatic int e4m3_units(int code);
    int e;
    int f;
    int mag;
    e = (code >> 3) & 15;
    f = code & 7;
    if (e == 0) mag = f;
    else if (e == 15 && f == 7) mag = E4M3_TOP;
    else mag = (8 + f) << (e - 1);
    return ((code & 'h80) != 0) ? -mag : mag;
  endfunction

  // FI32 rounding of the element times 2^x, not masked
  function automatic ref_fi32_t fp8_to_fi32(int code, int x);
    return to_fi32(e4m3_units(code), x - 9);
  endfunction

  // Code of a grid value given in steps of 2^-9
  function automatic int e4m3_code(longint units);
    longint mag;
    int     n;
    int     code;
    mag = (units < 0) ? -units : units;
    if (mag < 8) begin
      code = int'(mag);
    end else begin
      n    = bit_length(mag);
      code = ((n - 3) << 3) | int'((mag >> (n - 4)) - 8);
    end
    return (units < 0) ? (code | 'h80) : code;
  endfunction

  // |f| x 2^e rounded once to nearest even onto the E4M3 grid of x, in
  // steps of 2^(x - 9), saturated to 448 x 2^x
  function automatic longint e4m3_grid(longint mag, int e, int x);
    int     binade;
    int     step;
    int     sh;
    longint n;
    if (mag == 0) return 0;
    binade = e + bit_length(mag) - 1 - x;
    step   = (binade < -6) ? -9 : binade - 3;
    sh     = e - x - step;
    n      = (sh >= 0) ? (mag <<< sh) : round_shift(mag, -sh);
    n      = n <<< (step + 9);
    return (n > E4M3_TOP) ? E4M3_TOP : n;
  endfunction

  // Requantization of one block to MXFP8, not masked
  function automatic void requant_fp8(input ref_fi32_t v[], output int codes[], output int x);
    bit     any;
    int     best_binade;
    longint best_sig;
    codes = new[v.size()];
    any   = 0;
    best_binade = 0;
    best_sig    = 0;
    // Largest magnitude: binade first, then the significand scaled to 24 bits
    foreach (v[i]) begin
      longint mag;
      int     b;
      longint sig;
      if (v[i].f == 0) continue;
      mag = (v[i].f < 0) ? -longint'(v[i].f) : longint'(v[i].f);
      b   = v[i].e + bit_length(mag) - 1;
      sig = mag <<< (24 - bit_length(mag));
      if (!any || b > best_binade || (b == best_binade && sig > best_sig)) begin
        best_binade = b;
        best_sig    = sig;
      end
      any = 1;
    end
    if (!any) begin
      x = -128;
      foreach (v[i]) codes[i] = 0;
      return;
    end
    // 1.8125 is 29/16 of the binade
    x = (best_sig * 16 <= 29 * (longint'(1) <<< 23)) ? best_binade - 8 : best_binade - 7;
    if (x < -128) x = -128;
    if (x > 127) x = 127;
    foreach (v[i]) begin
      longint mag;
      longint g;
      mag = (v[i].f < 0) ? -longint'(v[i].f) : longint'(v[i].f);
      g   = e4m3_grid(mag, v[i].e, x);
      codes[i] = (g == 0) ? 0 : e4m3_code((v[i].f < 0) ? -g : g);
    end
  endfunction

  // ==========================================================================
  // Word access
  // ==========================================================================
  function automatic int get_byte(word_t w, int i);
    return int'($signed(w[i*8+:8]));
  endfunction

  function automatic int get_code(word_t w, int i);
    return int'(w[i*8+:8]);
  endfunction

  // FI32 conversion of element i of a row in either format
  function automatic ref_fi32_t elem_fi32(word_t w, int i, int e, bit fp8);
    return fp8 ? fp8_to_fi32(get_code(w, i), e) : to_fi32(get_byte(w, i), e);
  endfunction

  function automatic word_t with_byte(word_t w, int i, int v);
    word_t x;
    x = w;
    x[i*8+:8] = 8'(v);
    return x;
  endfunction

  // ==========================================================================
  // One move, its first rows only when an abort cut it short
  // ==========================================================================
  function automatic void apply_move(ref word_t mem[], input cmd_tmu_t c, input int c1,
                                     input int c2, input int nrows);
    int src;
    int dst;
    int src_row;
    int dst_row;
    src_row = int'(c.src_row);
    dst_row = int'(c.dst_row);
    src = (int'(c.src_base) + c1 * int'(c.src_stride1) + c2 * int'(c.src_stride2)) % GBUF_WORDS;
    dst = (int'(c.dst_base) + c1 * int'(c.dst_stride1) + c2 * int'(c.dst_stride2)) % GBUF_WORDS;
    case (c.kind)
      TMU_COPY: begin
        for (int r = 0; r < nrows; r++) begin
          mem[dst+1+dst_row+r] = mem[src+1+src_row+r];
          mem[dst] = with_byte(mem[dst], dst_row + r, get_byte(mem[src], src_row + r));
        end
      end
      TMU_ZERO: begin
        for (int r = 0; r < nrows; r++) begin
          mem[dst+1+dst_row+r] = '0;
          mem[dst] = with_byte(mem[dst], dst_row + r, -128);
        end
      end
      default: begin
        int    e_src;
        word_t token;
        e_src = get_byte(mem[src], src_row);
        token = mem[src+1+src_row];
        for (int ch = 0; ch < nrows; ch++) begin
          ref_fi32_t v[];
          int        elems[];
          int        eb;
          int        e_old;
          word_t     row;
          v     = new[BLOCK];
          row   = mem[dst+1+ch];
          e_old = get_byte(mem[dst], ch);
          for (int i = 0; i < BLOCK; i++) begin
            if (i == dst_row) v[i] = elem_fi32(token, ch, e_src, c.src_fp8);
            else v[i] = elem_fi32(row, i, e_old, c.dst_fp8);
          end
          if (c.dst_fp8) requant_fp8(v, elems, eb);
          else requant(v, elems, eb);
          for (int i = 0; i < BLOCK; i++) row = with_byte(row, i, elems[i]);
          mem[dst+1+ch] = row;
          mem[dst] = with_byte(mem[dst], ch, eb);
        end
      end
    endcase
  endfunction

  function automatic int cmd_moves(cmd_tmu_t c);
    return int'(c.count1) * int'(c.count2);
  endfunction

  // Move n in command order, count1 innermost
  function automatic void apply_moves(ref word_t mem[], input cmd_tmu_t c, input int first,
                                      input int last);
    for (int n = first; n < last; n++) begin
      apply_move(mem, c, n % int'(c.count1), n / int'(c.count1), int'(c.rows));
    end
  endfunction

endpackage
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
