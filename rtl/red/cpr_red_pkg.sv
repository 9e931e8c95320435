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

  /* verilator lint_on UNUSEDPARAM */

endpackage
