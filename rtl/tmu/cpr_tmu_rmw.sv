// ============================================================================
// cpr_tmu_rmw.sv  Tensor unit row merge and requantizer pipeline
// ============================================================================
module cpr_tmu_rmw
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_tmu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Operations with their read data, in issue order
  input logic    i_valid,
  input tmu_op_t i_op,
  input word_t   i_data,

  // Words to write and end markers
  output logic     o_valid,
  output tmu_out_t o_out,

  output logic o_busy
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // An index ranks the older elements: q for MXINT8, and for E4M3 the
  // binade plus 9, plus one for a significand of 1.875, plus one
  localparam int unsigned Q_MAX = 18;
  localparam int unsigned Q_W = $clog2(Q_MAX + 1);
  localparam int unsigned D_W = EXP_W + 2;
  localparam int unsigned RIGHT_MAX = ELEM_W + 1;
  localparam int unsigned LEFT_MAX = ELEM_W - 1;
  localparam int unsigned WIDE_W = 2 * ELEM_W + 1;

  // E4M3 fields and grid
  localparam int unsigned CODE_W = ELEM_W - 1;
  localparam int unsigned FIELD_F_W = 3;
  localparam int unsigned FIELD_E_W = CODE_W - FIELD_F_W;
  localparam int unsigned DROP_MAX = 6;
  localparam int unsigned NEW_LEFT = 3;
  localparam int unsigned NEW_FRAC = 12;
  localparam int unsigned NEW_SHIFT_MAX = NEW_LEFT + ELEM_W + 2;
  localparam int unsigned NEW_EXT_W = ELEM_W + NEW_LEFT + NEW_FRAC;

  typedef logic [Q_W-1:0] q_t;
  typedef logic [Q_MAX-1:0] thermo_t;
  typedef logic signed [D_W-1:0] dexp_t;
  // Top of a new element less its place, from -9 to 1
  localparam int unsigned OFFSET_W = 5;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [ELEM_W-1:0] magnitude_t;

  // New element of a V append, sign and magnitude
  typedef struct packed {
    logic       negative;
    magnitude_t magnitude;
  } token_t;
  // A move between E4M3 grids of more than 31 leaves every code zero, and
  // no non-zero code is moved by less than -17
  localparam int unsigned GRID_W = 6;
  typedef logic signed [GRID_W-1:0] grid_shift_t;
  typedef logic signed [GRID_W:0] grid_binade_t;

  // Element after the shift to the block exponent, before rounding
  typedef struct packed {
    elem_t low;
    logic  guard;
    logic  sticky;
    logic  over;
    logic  negative;
  } part_t;

  localparam dexp_t TOP_MIN = -dexp_t'(112);
  localparam dexp_t X_MIN = -dexp_t'(128);
  localparam dexp_t X_MAX = dexp_t'(127);
  localparam grid_shift_t GRID_MAX = grid_shift_t'(31);
  localparam grid_shift_t GRID_MIN = -grid_shift_t'(32);
  // Below this X the FI32 conversion of an E4M3 element rounds, onto the
  // grid of this X, whose finest step is the FI32 step 2^-128
  localparam bexp_t X_EXACT = -bexp_t'(119);
  // Binade plus 9 of the smallest normal and of the largest E4M3 value
  localparam dexp_t NORMAL_BINADE = dexp_t'(3);
  localparam int unsigned E4M3_TOP_BINADE = 17;
  // Index bias: the FI32 exponent plus 16 of m x 2^E is E + q - 8, and the
  // fit exponent of E4M3 codes at X is X + index - 18
  localparam dexp_t INT_BIAS = dexp_t'(8);
  localparam dexp_t FP8_BIAS = dexp_t'(18);
  // An E4M3 value is its significand 8 to 15 times 2^(X + binade + 9 - 12)
  localparam dexp_t SIGNIFICAND_BIAS = dexp_t'(12);
  // Units of a grid are 2^(X - 9)
  localparam dexp_t UNIT_BIAS = dexp_t'(9);
  localparam dexp_t STEP_BIAS = UNIT_BIAS - dexp_t'(1) - NORMAL_BINADE;
  // Largest significand that still fits 448 at X = b - 8, 1.8125 scaled to
  // eight bits
  localparam logic [ELEM_W-1:0] FIT_SIGNIFICAND = ELEM_W'('b1110_1000);
  // Codes that no conversion writes besides the mask code
  localparam logic [ELEM_W-1:0] CODE_TOP_ALIAS = ELEM_W'('h7f);
  localparam logic [ELEM_W-1:0] CODE_NEGATIVE_ZERO = ELEM_W'('h80);

  // Place of the highest significant bit: the FI32 exponent of m x 2^E,
  // plus 16, is E + q - 8. Zero gives 0, -1 gives 1, -128 and 127 give 8.
  function automatic q_t elem_q(elem_t m);
    q_t q;
    q = (m == '0) ? q_t'(0) : q_t'(1);
    for (int j = 0; j < ELEM_W - 1; j++) begin
      if (m[j] != m[ELEM_W-1]) begin
        q = q_t'(j + 2);
      end
    end
    return q;
  endfunction

  // Bit k is set when q is above k, so that the largest q of a set of
  // elements is the OR of their codes
  function automatic thermo_t q_thermo(q_t q);
    thermo_t t;
    for (int k = 0; k < Q_MAX; k++) begin
      t[k] = q > q_t'(k);
    end
    return t;
  endfunction

  function automatic q_t thermo_q(thermo_t t);
    q_t q;
    q = '0;
    for (int k = 0; k < Q_MAX; k++) begin
      if (t[k]) begin
        q = q_t'(k + 1);
      end
    end
    return q;
  endfunction

  function automatic elem_t word_elem(word_t word, int unsigned i);
    return word[i*ELEM_W+:ELEM_W];
  endfunction

  // Bit length of a magnitude
  function automatic dexp_t bit_length(magnitude_t a);
    dexp_t n;
    n = '0;
    for (int j = 0; j < ELEM_W; j++) begin
      if (a[j]) begin
        n = dexp_t'(j + 1);
      end
    end
    return n;
  endfunction

  function automatic magnitude_t magnitude(elem_t m);
    return m[ELEM_W-1] ? ELEM_W'(-m) : ELEM_W'(m);
  endfunction

  // E4M3 magnitude at X moved onto the grid of X + d. A normal result is
  // exact and a subnormal one leaves its guard and sticky bits, so that the
  // rounded code is the low bits plus the increment, carry included.
  function automatic part_t e4m3_to_grid(logic [ELEM_W-1:0] code, grid_shift_t d);
    e4m3_t                           dec;
    grid_binade_t                    binade;
    int unsigned                     drop;
    logic [E4M3_MANT_W+DROP_MAX-1:0] ext;
    part_t                           p;
    dec        = e4m3_decode(code);
    binade     = grid_binade_t'(dec.binade) - grid_binade_t'(d);
    p          = '0;
    p.negative = dec.negative;
    if (dec.zero) begin
      p.low = '0;
    end else if (binade >= grid_binade_t'(NORMAL_BINADE)) begin
      p.low = elem_t'({FIELD_E_W'(binade - grid_binade_t'(2)), dec.mant[FIELD_F_W-1:0]});
    end else begin
      // Six places or more leave only the sticky bit
      binade   = grid_binade_t'(NORMAL_BINADE) - binade;
      drop     = (binade > grid_binade_t'(DROP_MAX)) ? DROP_MAX : int'(binade);
      ext      = {dec.mant, DROP_MAX'(0)} >> drop;
      p.low    = elem_t'(ext[E4M3_MANT_W+DROP_MAX-1:DROP_MAX]);
      p.guard  = ext[DROP_MAX-1];
      p.sticky = |ext[DROP_MAX-2:0];
    end
    return p;
  endfunction

  // Move of an E4M3 block at X onto the grid of max(X, -119)
  function automatic grid_shift_t exact_shift(bexp_t x);
    return (x < X_EXACT) ? grid_shift_t'(X_EXACT - x) : '0;
  endfunction

  // FI32 value of an E4M3 element: its code on the grid of max(X, -119)
  function automatic logic [ELEM_W-1:0] e4m3_exact(logic [ELEM_W-1:0] code, grid_shift_t g);
    /* verilator lint_off UNUSEDSIGNAL */
    part_t p;
    /* verilator lint_on UNUSEDSIGNAL */
    p = e4m3_to_grid(code, g);
    return {p.negative, code_t'(p.low) + code_t'(p.guard && (p.sticky || p.low[0]))};
  endfunction

  // Index of the FI32 value of an E4M3 element: the binade plus 9 on the
  // grid of max(X, -119), one more where the significand is 1.875, and one
  // more again so that zero is 0. A subnormal count from 0 to 8 of the
  // finest step has its bit length as index. It is formed beside the
  // rounding rather than from the rounded code, to keep stage M short.
  function automatic q_t e4m3_exact_q(logic [ELEM_W-1:0] code, grid_shift_t g);
    /* verilator lint_off UNUSEDSIGNAL */
    e4m3_t dec;
    part_t p;
    /* verilator lint_on UNUSEDSIGNAL */
    grid_binade_t binade;
    code_t        count;
    q_t           q;
    dec    = e4m3_decode(code);
    binade = grid_binade_t'(dec.binade) - grid_binade_t'(g);
    p      = e4m3_to_grid(code, g);
    count  = code_t'(p.low) + code_t'(p.guard && (p.sticky || p.low[0]));
    q      = q_t'(bit_length(magnitude_t'(count)));
    if (binade >= grid_binade_t'(NORMAL_BINADE)) begin
      q = q_t'(binade) + q_t'(&dec.mant) + q_t'(1);
    end
    return dec.zero ? '0 : q;
  endfunction

  // m x 2^E moved to the block exponent, as m x 2^-d
  function automatic part_t int_part(elem_t m, dexp_t d);
    logic signed [WIDE_W-1:0]   wide;
    logic signed [2*ELEM_W-1:0] raised;
    int unsigned                left;
    int unsigned                right;
    part_t                      p;

    // Both directions are formed and the sign of d picks one. A non-zero
    // element moves up past its redundant sign bits only when the block
    // exponent is limited to 127.
    left   = (d < -dexp_t'(LEFT_MAX)) ? LEFT_MAX : int'(-int'(d));
    right  = (d > dexp_t'(RIGHT_MAX)) ? RIGHT_MAX : int'(d);
    raised = (2 * ELEM_W)'(m) <<< left;
    wide   = $signed({m, {(WIDE_W - ELEM_W) {1'b0}}}) >>> right;

    p.negative = m[ELEM_W-1];
    if (d < 0) begin
      p.low    = raised[ELEM_W-1:0];
      p.guard  = 1'b0;
      p.sticky = 1'b0;
      p.over   = (d < -dexp_t'(LEFT_MAX)) && (m != '0) ||
                 !((raised[2*ELEM_W-1:ELEM_W-1] == '0) || (&raised[2*ELEM_W-1:ELEM_W-1]));
    end else begin
      p.low    = wide[WIDE_W-1-:ELEM_W];
      p.guard  = wide[WIDE_W-ELEM_W-1];
      p.sticky = |wide[WIDE_W-ELEM_W-2:0];
      p.over   = 1'b0;
    end
    return p;
  endfunction

  // Value a x 2^(X - d) onto the E4M3 grid of X. With u = a x 2^(9 - d)
  // in units of 2^(X - 9) and s = max(binade of u - 3, 0), the code is 8s
  // plus u / 2^s rounded, carry included. Here a is shifted right by
  // s - 9 + d, taken 3 places early.
  function automatic part_t fp8_part(magnitude_t a, logic negative, dexp_t d);
    dexp_t                length;
    dexp_t                step;
    dexp_t                drop;
    int unsigned          shift;
    logic [NEW_EXT_W-1:0] ext;
    part_t                p;
    length     = bit_length(a);
    step       = length + STEP_BIAS - d;
    step       = (step < 0) ? '0 : step;
    drop       = d - (UNIT_BIAS - dexp_t'(NEW_LEFT));
    drop       = (drop < length - dexp_t'(1)) ? length - dexp_t'(1) : drop;
    shift      = (drop > dexp_t'(NEW_SHIFT_MAX)) ? NEW_SHIFT_MAX :
                 (drop < 0) ? 0 : int'(drop);
    ext        = {a, NEW_LEFT'(0), NEW_FRAC'(0)} >> shift;
    p          = '0;
    p.negative = negative;
    if (a != '0) begin
      p.low    = elem_t'({step[FIELD_E_W-1:0], FIELD_F_W'(0)}) +
                 elem_t'(ext[NEW_FRAC+E4M3_MANT_W-1:NEW_FRAC]);
      p.guard  = ext[NEW_FRAC-1];
      p.sticky = |ext[NEW_FRAC-2:0];
    end
    return p;
  endfunction

  function automatic logic fp8_codes_legal(word_t word);
    logic legal;
    legal = 1'b1;
    for (int i = 0; i < BLOCK; i++) begin
      logic [ELEM_W-1:0] code;
      code  = word[i*ELEM_W+:ELEM_W];
      legal = legal && code != CODE_TOP_ALIAS && code != CODE_NEGATIVE_ZERO && code != E4M3_MASK;
    end
    return legal;
  endfunction

  // Every older E4M3 element lands at or below the top binade of the grid
  function automatic logic fp8_old_fits(word_t word, grid_shift_t d, tmu_byte_t pos);
    logic fits;
    fits = 1'b1;
    for (int i = 0; i < BLOCK; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      e4m3_t dec;
      /* verilator lint_on UNUSEDSIGNAL */
      dec  = e4m3_decode(word[i*ELEM_W+:ELEM_W]);
      fits = fits && (pos == tmu_byte_t'(i) || dec.zero ||
                      grid_binade_t'(dec.binade) - grid_binade_t'(d) <=
                      grid_binade_t'(E4M3_TOP_BINADE));
    end
    return fits;
  endfunction

  // ==========================================================================
  // Captured words
  // ==========================================================================
  // The source exponent word, the token row and the destination exponent
  // word are held for the rows of their move, which follow in order.
  word_t src_exp_r;
  word_t token_r;
  word_t dst_exp_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_op.op == TOP_SRC_EXP) begin
      src_exp_r <= i_data;
    end
    if (i_valid && i_op.op == TOP_SRC_ROW) begin
      token_r <= i_data;
    end
    if (i_valid && i_op.op == TOP_DST_EXP) begin
      dst_exp_r <= i_data;
    end
  end

  // ==========================================================================
  // Stage X: row word and its bytes
  // ==========================================================================
  // The moves of E4M3 elements onto the grid of -119 are taken here, off
  // the exponent search of stage M
  bexp_t src_exp;
  bexp_t old_exp_byte;

  assign src_exp      = src_exp_r[i_op.sbyte*EXP_W+:EXP_W];
  assign old_exp_byte = dst_exp_r[i_op.dbyte*EXP_W+:EXP_W];

  logic        x_valid_r;
  tmu_op_t     x_op_r;
  word_t       x_word_r;
  bexp_t       x_esrc_r;
  bexp_t       x_eold_r;
  grid_shift_t x_new_shift_r;
  grid_shift_t x_old_shift_r;
  elem_t       x_tok_r;

  always_ff @(posedge i_clk) begin
    x_op_r        <= i_op;
    x_word_r      <= (i_op.op == TOP_ROW && i_op.kind == TMU_ZERO) ? '0 : i_data;
    x_esrc_r      <= src_exp;
    x_eold_r      <= old_exp_byte;
    x_new_shift_r <= exact_shift(src_exp);
    x_old_shift_r <= exact_shift(old_exp_byte);
    x_tok_r       <= token_r[i_op.dbyte*ELEM_W+:ELEM_W];
  end

  // ==========================================================================
  // Stage M: FI32 conversion and the search over the older elements
  // ==========================================================================
  // E4M3 elements below X = -119 are first rounded onto the grid of -119,
  // as their FI32 conversion does, and later rounded again from there.
  logic    x_append;
  logic    x_fp8;
  bexp_t   old_exp;
  word_t   old_word;
  thermo_t old_thermo;

  assign x_append = (x_op_r.op == TOP_ROW) && (x_op_r.kind == TMU_APPEND);
  assign x_fp8    = x_append && x_op_r.dst_fp8;
  assign old_exp  = (x_fp8 && x_eold_r < X_EXACT) ? X_EXACT : x_eold_r;

  always_comb begin
    old_word   = x_word_r;
    old_thermo = '0;
    for (int i = 0; i < BLOCK; i++) begin
      if (x_fp8) begin
        old_word[i*ELEM_W+:ELEM_W] = e4m3_exact(word_elem(x_word_r, i), x_old_shift_r);
      end
      if (!(x_append && x_op_r.pos == tmu_byte_t'(i))) begin
        old_thermo |=
            q_thermo(x_fp8 ? e4m3_exact_q(word_elem(x_word_r, i), x_old_shift_r) :
                             elem_q(word_elem(x_word_r, i)));
      end
    end
  end

  // The new element as m x 2^p, m from -128 to 127 or an E4M3 significand
  // with its sign. A subnormal E4M3 element, or one that its FI32
  // conversion rounds, is taken as a count from 0 to 8 of the finest step
  // of the grid of max(X, -119). A copy takes p as its exponent byte.
  // The zero flag and the over bit are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  e4m3_t             new_dec;
  part_t             new_grid;
  /* verilator lint_on UNUSEDSIGNAL */
  code_t             new_count;
  logic              new_rounded;
  token_t            new_token;
  bexp_t             new_grid_exp;
  dexp_t             new_place;
  dexp_t             new_length;
  logic              new_power;
  offset_t           top_offset;

  always_comb begin
    new_dec      = e4m3_decode(x_tok_r);
    new_grid_exp = (x_esrc_r < X_EXACT) ? X_EXACT : x_esrc_r;
    new_grid     = e4m3_to_grid(x_tok_r, x_new_shift_r);
    new_count    = code_t'(new_grid.low) +
                   code_t'(new_grid.guard && (new_grid.sticky || new_grid.low[0]));
    new_rounded  = grid_binade_t'(new_dec.binade) - grid_binade_t'(x_new_shift_r) <
                   grid_binade_t'(NORMAL_BINADE);
    if (!x_op_r.src_fp8) begin
      new_token.negative  = x_tok_r[ELEM_W-1];
      new_token.magnitude = magnitude(x_tok_r);
      new_place           = dexp_t'(x_esrc_r);
    end else begin
      new_token.negative  = new_grid.negative;
      new_token.magnitude = new_rounded ? magnitude_t'(new_count) : magnitude_t'(new_dec.mant);
      new_place           = new_rounded ? dexp_t'(new_grid_exp) - UNIT_BIAS :
                            dexp_t'(x_esrc_r) + dexp_t'(new_dec.binade) - SIGNIFICAND_BIAS;
    end

    // The top is the FI32 exponent plus 16 for MXINT8 and the fit exponent
    // for MXFP8. Only its offset from the place is formed here, and the sum
    // is left to stage E beside the search, to keep stage M short. A
    // negative power of two has one significant bit less.
    new_length = bit_length(new_token.magnitude);
    new_power  = (new_token.magnitude & (new_token.magnitude - ELEM_W'(1))) == '0;
    if (x_op_r.dst_fp8) begin
      top_offset = offset_t'(new_length - UNIT_BIAS +
                             dexp_t'((new_token.magnitude << (dexp_t'(ELEM_W) - new_length)) >
                                     FIT_SIGNIFICAND));
    end else begin
      top_offset = offset_t'(new_length + dexp_t'(1) -
                             dexp_t'(new_token.negative && new_power) - INT_BIAS);
    end
  end

  logic    m_valid_r;
  logic    m_append_r;
  tmu_op_t m_op_r;
  word_t   m_word_r;
  thermo_t m_old_thermo_r;
  logic    m_new_live_r;
  offset_t m_top_offset_r;
  token_t  m_token_r;
  dexp_t   m_new_place_r;
  bexp_t   m_eold_r;

  always_ff @(posedge i_clk) begin
    m_append_r     <= x_append;
    m_op_r         <= x_op_r;
    m_word_r       <= old_word;
    m_old_thermo_r <= old_thermo;
    m_new_live_r   <= new_token.magnitude != '0;
    m_top_offset_r <= top_offset;
    m_token_r      <= new_token;
    m_new_place_r  <= new_place;
    m_eold_r       <= old_exp;
  end

  // ==========================================================================
  // Stage E: block exponent and shift amounts
  // ==========================================================================
  // Every converted element is an exact value m x 2^E, so the MXINT8 block
  // exponent is the largest max(-112, E + q - 8) among the non-zero
  // elements, limited to 127, and the MXFP8 X is the largest fit exponent
  // limited to -128 and 127. The rounding of m x 2^(E - Eb) is formed from
  // m directly.
  logic  m_fp8;
  q_t    old_q;
  dexp_t top_old;
  dexp_t top_new;
  dexp_t top;
  dexp_t top_min;
  bexp_t block_exp;
  dexp_t d_old;
  dexp_t d_new;
  bexp_t exp_byte;

  assign m_fp8 = m_op_r.dst_fp8;

  always_comb begin
    old_q   = thermo_q(m_old_thermo_r);
    top_old = dexp_t'(m_eold_r) + dexp_t'(old_q) - (m_fp8 ? FP8_BIAS : INT_BIAS);
    top_new = m_new_place_r + dexp_t'(m_top_offset_r);
    top_min = m_fp8 ? X_MIN : TOP_MIN;
    if (old_q == '0) begin
      top = top_new;
    end else if (!m_new_live_r) begin
      top = top_old;
    end else begin
      top = (top_old > top_new) ? top_old : top_new;
    end
    if (old_q == '0 && !m_new_live_r) begin
      block_exp = BLOCK_EXP_EMPTY;
    end else if (top > X_MAX) begin
      block_exp = bexp_t'(X_MAX);
    end else begin
      block_exp = bexp_t'((top < top_min) ? top_min : top);
    end

    d_old = '0;
    d_new = '0;
    if (m_append_r) begin
      d_old = dexp_t'(block_exp) - dexp_t'(m_eold_r);
      d_new = dexp_t'(block_exp) - m_new_place_r;
    end

    case (m_op_r.kind)
      TMU_APPEND: exp_byte = block_exp;
      TMU_ZERO:   exp_byte = BLOCK_EXP_EMPTY;
      default:    exp_byte = bexp_t'(m_new_place_r);
    endcase
  end

  logic        e_valid_r;
  tmu_op_t     e_op_r;
  word_t       e_word_r;
  grid_shift_t e_d_old_r;
  dexp_t       e_d_new_r;
  token_t      e_token_r;
  logic        e_append_r;
  bexp_t       e_exp_byte_r;

  always_ff @(posedge i_clk) begin
    e_op_r       <= m_op_r;
    e_word_r     <= m_word_r;
    e_d_old_r    <= (d_old > dexp_t'(GRID_MAX)) ? GRID_MAX :
                    (d_old < dexp_t'(GRID_MIN)) ? GRID_MIN : grid_shift_t'(d_old);
    e_d_new_r    <= d_new;
    e_token_r    <= m_token_r;
    e_append_r   <= m_append_r;
    e_exp_byte_r <= exp_byte;
  end

  // ==========================================================================
  // Stage H: shift to the block exponent
  // ==========================================================================
  logic  e_fp8;
  elem_t new_elem;
  part_t new_part;
  part_t part     [BLOCK];

  assign e_fp8    = e_append_r && e_op_r.dst_fp8;
  assign new_elem = e_token_r.negative ? -elem_t'(e_token_r.magnitude) :
                                         elem_t'(e_token_r.magnitude);
  assign new_part = e_fp8 ? fp8_part(e_token_r.magnitude, e_token_r.negative, e_d_new_r) :
                            int_part(new_elem, e_d_new_r);

  always_comb begin
    for (int i = 0; i < BLOCK; i++) begin
      if (e_append_r && e_op_r.pos == tmu_byte_t'(i)) begin
        part[i] = new_part;
      end else if (e_fp8) begin
        part[i] = e4m3_to_grid(word_elem(e_word_r, i), e_d_old_r);
      end else begin
        part[i] = int_part(word_elem(e_word_r, i), dexp_t'(e_d_old_r));
      end
    end
  end

  logic    h_valid_r;
  // The read and byte fields have been used by now
  /* verilator lint_off UNUSEDSIGNAL */
  tmu_op_t h_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    h_fp8_r;
  part_t   h_part_r     [BLOCK];
  bexp_t   h_exp_byte_r;

  always_ff @(posedge i_clk) begin
    h_op_r       <= e_op_r;
    h_fp8_r      <= e_fp8;
    h_part_r     <= part;
    h_exp_byte_r <= e_exp_byte_r;
  end

  // ==========================================================================
  // Stage R: round, saturate and merge the exponent word
  // ==========================================================================
  word_t row_word;
  logic  any_over;
  logic  fp8_high;

  always_comb begin
    any_over = 1'b0;
    fp8_high = 1'b0;
    for (int i = 0; i < BLOCK; i++) begin
      logic signed [ELEM_W:0] sum;
      elem_t                  elem;
      sum = (ELEM_W + 1)'(h_part_r[i].low) +
            (ELEM_W + 1)'(h_part_r[i].guard && (h_part_r[i].sticky || h_part_r[i].low[0]));
      if (h_fp8_r) begin
        // A result of zero of either sign is written as 0x00
        elem = {h_part_r[i].negative && (sum != '0), sum[CODE_W-1:0]};
      end else if (h_part_r[i].over) begin
        elem = h_part_r[i].negative ? -8'sd128 : 8'sd127;
      end else if (sum > 9'sd127) begin
        elem = 8'sd127;
      end else if (sum < -9'sd128) begin
        elem = -8'sd128;
      end else begin
        elem = elem_t'(sum);
      end
      row_word[i*ELEM_W+:ELEM_W] = elem;
      any_over = any_over || h_part_r[i].over;
      fp8_high = fp8_high || (h_fp8_r && (sum[ELEM_W:CODE_W] != '0 || &sum[CODE_W-1:0]));
    end
  end

  // The destination exponent word passes the datapath unchanged and is
  // loaded here, then each row places its byte, and the end of the move
  // writes the word once. An end that rides on the next move's exponent
  // read writes the word before that read loads it.
  word_t exp_word_r;

  always_ff @(posedge i_clk) begin
    if (h_valid_r && h_op_r.op == TOP_DST_EXP) begin
      exp_word_r <= row_word;
    end else if (h_valid_r && h_op_r.op == TOP_ROW) begin
      exp_word_r[h_op_r.dbyte*EXP_W+:EXP_W] <= h_exp_byte_r;
    end
  end

  assign o_valid        = h_valid_r && (h_op_r.wr || h_op_r.move_end || h_op_r.cmd_last);
  assign o_out.wr       = h_op_r.wr;
  assign o_out.move_end = h_op_r.move_end;
  assign o_out.cmd_last = h_op_r.cmd_last;
  assign o_out.tag      = h_op_r.tag;
  assign o_out.addr     = h_op_r.waddr;
  assign o_out.data     = (h_op_r.op == TOP_ROW) ? row_word : exp_word_r;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
      m_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
      h_valid_r <= 1'b0;
    end else begin
      x_valid_r <= i_valid;
      m_valid_r <= x_valid_r;
      e_valid_r <= m_valid_r;
      h_valid_r <= e_valid_r;
    end
  end

  assign o_busy = x_valid_r || m_valid_r || e_valid_r || h_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_in_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_op));

  a_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h_valid_r && h_op_r.op == TOP_ROW |-> !$isunknown({row_word, h_exp_byte_r}));

  // An element leaves the MXINT8 range only as an E4M3 token of a block
  // whose exponent is limited to 127
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h_valid_r && h_op_r.op == TOP_ROW && any_over |->
    h_op_r.kind == TMU_APPEND && h_op_r.src_fp8 && !h_op_r.dst_fp8 &&
    h_exp_byte_r == bexp_t'(X_MAX));

  // No MXFP8 value rounds above 448 x 2^X, so no code needs saturation
  a_fp8_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h_valid_r && h_op_r.op == TOP_ROW |-> !fp8_high);

  // X is never below the fit exponent of an older element
  a_fp8_old_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    e_valid_r && e_fp8 |-> fp8_old_fits(e_word_r, e_d_old_r, e_op_r.pos));

  // A requantized MXFP8 row never holds 0x7F, 0x80 or 0xFF
  a_fp8_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h_valid_r && h_op_r.op == TOP_ROW && h_fp8_r |-> fp8_codes_legal(row_word));

  // An MXFP8 row is all zero exactly when no value is live, and then its X
  // is -128
  a_fp8_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h_valid_r && h_op_r.op == TOP_ROW && h_fp8_r && row_word == '0 |->
    h_exp_byte_r == BLOCK_EXP_EMPTY);

  // Formats are set for V append only
  a_fp8_append_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_op.kind != TMU_APPEND |-> !i_op.src_fp8 && !i_op.dst_fp8);

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> !$isunknown({o_out.wr, o_out.move_end, o_out.cmd_last, o_out.tag}));

endmodule
