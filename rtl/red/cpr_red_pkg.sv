// ============================================================================
// cpr_red_pkg.sv  Reduction channel types and value keys
// ============================================================================
package cpr_red_pkg;

  /* verilator lint_off UNUSEDPARAM */

  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_ppa_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned ROW_W      = BLOCK_W;
  // Exact block sum of squares: BLOCK squares of at most 2^14
  localparam int unsigned SUM_W      = 2 * ELEM_W + BLOCK_W;
  localparam int unsigned SUM_EXP_W  = EXP_W + 2;
  localparam int unsigned ADD_OP_W   = FRAC_W + 1;
  localparam int unsigned ADD_LEAD_W = $clog2(ADD_OP_W);
  localparam int unsigned KEY_W      = FI32_W;
  localparam int unsigned SUM_PAY_W  = SUM_W + SUM_EXP_W + ADD_LEAD_W;
  localparam int unsigned PAY_W      = (SUM_PAY_W > KEY_W) ? SUM_PAY_W : KEY_W;
  localparam int unsigned TILE_W     = $clog2(FI32_ROW_WORDS * BLOCK + 1);
  localparam int unsigned ROW_WORD_W = $clog2(FI32_ROW_WORDS);

  // Order key of a normalized FI32 value. Keys compare as unsigned numbers
  // in the order of the values, and the mask code has key 0, below all.
  typedef logic [KEY_W-1:0] key_t;

  localparam key_t KEY_MASK = '0;
  localparam key_t KEY_ZERO = {1'b1, {(KEY_W - 1) {1'b0}}};

  // ==========================================================================
  // Word classification and candidates
  // ==========================================================================
  // fresh marks the first word of a row in block 0, which starts the row's
  // running value. last marks the word that makes the row's value final, in
  // the last block, and tile_end the last word of a tile.
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic             fresh;
    logic             last;
    logic             tile_end;
  } cls_t;

  // Payload: the key of a maximum, or block sum, exponent and lead count
  typedef struct packed {
    cls_t             cls;
    logic [PAY_W-1:0] pay;
  } cand_t;

  typedef struct packed {
    logic [ADD_LEAD_W-1:0]      lead;
    logic signed [SUM_EXP_W-1:0] exp;
    logic signed [SUM_W-1:0]     sum;
  } sum_pay_t;

  // Walk position of a word in the command
  typedef struct packed {
    logic [KBLK_W-1:0] block;
    logic [TILE_W-1:0] word;
    logic [ROWS_W-1:0] rows_left;
  } walk_t;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // A value frac x 2^exp that is neither zero nor the mask code, normalized
  // by 3.2: shifted up to its leading bit or down to exponent -128
  function automatic fi32_t fi32_normalize(logic signed [FRAC_W-1:0] frac,
                                           logic signed [EXP_W-1:0] exp);
    lead_t             lead;
    logic [EXP_W:0]    room;
    logic [EXP_W:0]    shift;
    fi32_t             value;
    lead  = lead_signs(LEAD_MAX_W'($signed(frac)), FRAC_W);
    room  = (EXP_W + 1)'($signed(exp)) + (EXP_W + 1)'(2 ** (EXP_W - 1));
    shift = ((EXP_W + 1)'(lead) < room) ? (EXP_W + 1)'(lead) : room;
    value.frac = frac <<< shift;
    value.exp  = exp - EXP_W'(shift);
    return value;
  endfunction

  function automatic key_t key_of(fi32_t value);
    if (value.frac == '0) begin
      return KEY_ZERO;
    end
    if (value.frac[FRAC_W-1]) begin
      return {1'b0, ~(value.exp ^ 8'h80), value.frac[FRAC_W-2:0]};
    end
    return {1'b1, value.exp ^ 8'h80, value.frac[FRAC_W-2:0]};
  endfunction

  function automatic fi32_t fi32_of_key(key_t key);
    fi32_t value;
    if (key == KEY_ZERO) begin
      return FI32_ZERO;
    end
    value.frac = {!key[KEY_W-1], key[FRAC_W-2:0]};
    value.exp  = key[KEY_W-1] ? (key[KEY_W-2:FRAC_W-1] ^ 8'h80) :
                                ~(key[KEY_W-2:FRAC_W-1] ^ 8'h80);
    return value;
  endfunction

  function automatic key_t key_max(key_t a, key_t b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // E4M3 maximum
  // ==========================================================================
  // The code with its magnitude bits inverted when negative orders as a
  // signed byte by value, and puts 0xFF on -128 like the MXINT8 mask. The
  // same inversion turns it back.
  function automatic logic [ELEM_W-1:0] e4m3_order_code(logic [ELEM_W-1:0] code);
    return code ^ {1'b0, {(ELEM_W - 1) {code[ELEM_W-1]}}};
  endfunction

  // An element is its significand (8 to 15) times 2^e. The FI32 rounding
  // of e4m3_to_fi32 is then worked on the four significand bits: the sign
  // is applied before the shift, and only a value below 2^-128 is rounded.
  localparam int unsigned E4M3_TOP_SHIFT = FRAC_W - 1 - E4M3_MANT_W;
  localparam int unsigned E4M3_DROP_MAX  = E4M3_MANT_W + 1;
  localparam int unsigned E4M3_BIAS      = 12;

  typedef logic signed [OP_EXP_W:0] e4m3_room_t;

  // Each part of the element takes only some fields of the decode
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic op_exp_t e4m3_exp(logic [ELEM_W-1:0] code, bexp_t x);
    e4m3_t d;
    d = e4m3_decode(code);
    return op_exp_t'(x) + op_exp_t'(d.binade) - op_exp_t'(E4M3_BIAS);
  endfunction

  function automatic fi32_t e4m3_fi32_at(logic [ELEM_W-1:0] code, op_exp_t e);
    e4m3_t                                 d;
    e4m3_room_t                            room;
    logic [E4M3_MANT_W+E4M3_DROP_MAX-1:0]  ext;
    logic [E4M3_MANT_W-1:0]                kept;
    logic                                  round_up;
    logic signed [E4M3_MANT_W+1:0]         sig;
    logic [$clog2(E4M3_TOP_SHIFT + 2)-1:0] shift;
    logic [$clog2(E4M3_DROP_MAX + 1)-1:0]  drop;
    fi32_t                                 value;

    d    = e4m3_decode(code);
    room = e4m3_room_t'(e) - e4m3_room_t'(FI32_EXP_MIN);
    sig  = $signed({2'b00, d.mant});

    if (room < 0) begin
      // Below 2^-128: rounded to nearest even at exponent -128
      drop      = (room < -e4m3_room_t'(E4M3_DROP_MAX)) ? $bits(drop)'(E4M3_DROP_MAX) :
                                                       $bits(drop)'(-room);
      ext       = {d.mant, {E4M3_DROP_MAX{1'b0}}} >> drop;
      kept      = ext[E4M3_MANT_W+E4M3_DROP_MAX-1-:E4M3_MANT_W];
      round_up  = ext[E4M3_DROP_MAX-1] && ((|ext[E4M3_DROP_MAX-2:0]) || kept[0]);
      sig       = $signed({2'b00, kept + E4M3_MANT_W'(round_up)});
      shift     = '0;
      value.exp = FI32_EXP_MIN;
    end else if (room < e4m3_room_t'(E4M3_TOP_SHIFT)) begin
      shift     = $bits(shift)'(room);
      value.exp = FI32_EXP_MIN;
    end else if (d.negative && d.mant == E4M3_MANT_W'(8) && room > e4m3_room_t'(E4M3_TOP_SHIFT)) begin
      // -2^22 is written as -2^23 one exponent lower
      shift     = $bits(shift)'(E4M3_TOP_SHIFT + 1);
      value.exp = bexp_t'(e - op_exp_t'(E4M3_TOP_SHIFT + 1));
    end else begin
      shift     = $bits(shift)'(E4M3_TOP_SHIFT);
      value.exp = bexp_t'(e - op_exp_t'(E4M3_TOP_SHIFT));
    end

    if (d.negative) begin
      sig = -sig;
    end
    value.frac = FRAC_W'(sig) <<< shift;
    if (d.zero || sig == '0) begin
      return FI32_ZERO;
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage
