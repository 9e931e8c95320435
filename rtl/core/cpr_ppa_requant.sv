// ============================================================================
// cpr_ppa_requant.sv  FI32 to MXINT8 and MXFP8 row requantizer
// ============================================================================
module cpr_ppa_requant
  import cpr_pkg::*;
  import cpr_core_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic       i_valid,
  // The valid bit and the size fields of the beat are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input acc_drain_t i_beat,
  /* verilator lint_on UNUSEDSIGNAL */

  // Row word, and the exponent word after the last row of a tile
  output logic   o_row_valid,
  output gaddr_t o_row_addr,
  output word_t  o_row_word,
  output logic   o_exp_valid,
  output gaddr_t o_exp_addr,
  output word_t  o_exp_word,
  output logic   o_tile_end,
  output tag_t   o_tag,
  output logic   o_last_tile,

  output logic o_busy
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned LANES = DRAIN_LANES;
  localparam int unsigned TREE_OUT = 2;
  localparam int unsigned TREE_LEVELS = $clog2(LANES / TREE_OUT);
  localparam int unsigned KEY_W = EXP_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned EXT_W = 32;
  localparam int unsigned GAP_W = EXP_W + 2;
  localparam int unsigned LAST_BEAT = DRAIN_BEATS - 1;
  localparam int unsigned BYTES_W = LANES * ELEM_W;
  localparam int unsigned ZERO_W = $clog2(FRAC_W + 1);
  localparam int unsigned ZERO_SEARCH_W = 2 ** ZERO_W;
  localparam int unsigned LEAD_W = $clog2(FRAC_W);
  localparam int unsigned LEAD_SEARCH_W = 2 ** LEAD_W;
  localparam int unsigned MANT_W = E4M3_MANT_W - 1;
  localparam int unsigned WINDOW_W = MANT_W + 1;
  localparam int unsigned FIELD_W = ELEM_W - 1;
  localparam int unsigned SCALE_W = FIELD_W - MANT_W + 1;
  localparam int unsigned STEPS_W = E4M3_MANT_W + 1;

  if (DRAIN_BEATS > 2 || LANES < 2 * TREE_OUT) begin : g_size_check
    $error("the requantizer takes rows of one or two beats of at least four lanes");
  end

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [ZERO_W-1:0] zeros_t;
  typedef logic signed [FRAC_W-1:0] frac_t;
  typedef logic [FRAC_W-1:0] mag_t;
  typedef logic [LEAD_W-1:0] lead_t;
  typedef logic signed [GAP_W-1:0] gap_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [DRAIN_BEAT_W-1:0] beat_idx_t;
  typedef fi32_t [LANES-1:0] beat_values_t;

  // A value with the leading one of its magnitude, as the search finds it
  typedef struct packed {
    fi32_t value;
    lead_t lead;
  } held_t;

  typedef held_t [LANES-1:0] beat_held_t;

  typedef struct packed {
    lead_t lead;
    logic  above;
  } search_t;

  typedef struct packed {
    lead_t length;
    logic  above;
  } bits_t;

  typedef struct packed {
    row_idx_t row;
    logic     tile_last;
    gaddr_t   out_addr;
    logic     masked;
    logic     fp8;
    tag_t     tag;
    logic     last_tile;
  } row_ctl_t;

  // Shifted element before rounding. For MXFP8, low holds the element in
  // steps of its binade and scale the E4M3 exponent field, with every
  // value of SCALE_SAT or more saturating.
  typedef struct packed {
    logic signed [ELEM_W-1:0] low;
    logic                     fits;
    logic                     negative;
    logic                     guard;
    logic                     sticky;
    logic                     mask;
    scale_t                   scale;
  } part_t;

  localparam bexp_t EB_OFFSET = 8'sd16;
  localparam elem_t ELEM_MAX = 8'sd127;
  localparam elem_t ELEM_MIN = -8'sd128;
  localparam elem_t ELEM_MIN_MASKED = -8'sd127;

  // An MXFP8 key is the binade of a value plus one when its significand is
  // above SIG_LIMIT (1.8125), offset so that every live key is above zero.
  // It is the exponent's offset binary plus the bit length of the fraction
  // plus that one. The block's X is the largest key less FP8_KEY_OFFSET.
  localparam int E4M3_TOP_BINADE = 8;
  localparam int E4M3_STEP_EXP = -9;
  localparam int FP8_KEY_OFFSET = 2 ** (EXP_W - 1) + 1 + E4M3_TOP_BINADE;
  localparam int FP8_BASE_OFFSET = E4M3_STEP_EXP + MANT_W;
  localparam logic [MANT_W:0] SIG_LIMIT = 4'b1101;
  localparam scale_t SCALE_SAT = scale_t'(2 ** (SCALE_W - 1));
  localparam logic [FIELD_W-1:0] FIELD_MAX = 7'h7e;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // Magnitude of a fraction less one when negative, which saves the
  // carry chain of a negation
  function automatic mag_t ones_magnitude(frac_t frac);
    return mag_t'(frac) ^ {FRAC_W{frac[FRAC_W-1]}};
  endfunction

  // Leading one of a magnitude by a tree of halves, zero for zero, with
  // the significand test of the position found. Every position tests its
  // own window of bits below it, and the tree selects the test along with
  // the position, which keeps a shift by the leading one off this path.
  function automatic search_t lead_search(mag_t mag, logic negative);
    mag_t                        under;
    logic  [FRAC_W+WINDOW_W-1:0] window_bits;
    logic  [  FRAC_W+WINDOW_W:0] rest_bits;
    logic  [       WINDOW_W-1:0] top;
    logic  [  LEAD_SEARCH_W-1:0] found;
    logic  [  LEAD_SEARCH_W-1:0] above;
    lead_t                       position    [LEAD_SEARCH_W];

    // OR of the bits at and below each position
    under = mag;
    for (int level = 0; level < LEAD_W; level++) begin
      for (int j = 0; j < FRAC_W; j++) begin
        if (((j >> level) & 1) == 1) begin
          under[j] = under[j] | under[((j>>(level+1))<<(level+1))+(1<<level)-1];
        end
      end
    end

    // The four bits below position j are at window_bits[j+:WINDOW_W], and
    // the OR of the bits under them is at rest_bits[j]
    window_bits = {mag, WINDOW_W'(0)};
    rest_bits   = {under, (WINDOW_W + 1)'(0)};
    found       = '0;
    above       = '0;
    for (int j = 0; j < LEAD_SEARCH_W; j++) begin
      position[j] = '0;
    end
    for (int j = 0; j < FRAC_W; j++) begin
      top      = window_bits[j+:WINDOW_W];
      found[j] = mag[j];
      above[j] = (top > SIG_LIMIT) || (top == SIG_LIMIT && (rest_bits[j] || negative));
    end

    // Search
    for (int level = 0; level < LEAD_W; level++) begin
      for (int j = 0; j < (LEAD_SEARCH_W >> (level + 1)); j++) begin
        position[j] = found[2*j+1] ? (position[2*j+1] | lead_t'(1 << level)) : position[2*j];
        above[j]    = found[2*j+1] ? above[2*j+1] : above[2*j];
        found[j]    = found[2*j] || found[2*j+1];
      end
    end
    return '{lead: position[0], above: above[0]};
  endfunction

  function automatic logic live_value(fi32_t value);
    return (value != FI32_MASK) && (value.frac != '0);
  endfunction

  // Live flag over the offset-binary exponent, the key of MXINT8
  function automatic key_t int_key(fi32_t value);
    return {live_value(value), ~value.exp[EXP_W-1], value.exp[EXP_W-2:0]};
  endfunction

  // Bit length of the magnitude, and whether the significand is above
  // SIG_LIMIT. The search reads a negative fraction as its magnitude less
  // one, which changes them only for the five fractions handled apart.
  function automatic bits_t fp8_bits(frac_t frac, search_t search);
    logic  negative;
    bits_t bits;
    negative = frac[FRAC_W-1];
    bits     = '{length: search.lead + lead_t'(1), above: search.above};

    // -1, -2, -4, -8 and -15
    if (negative && (&frac[FRAC_W-1:MANT_W+1])) begin
      case (frac[MANT_W:0])
        4'b1111: bits = '{length: lead_t'(1), above: 1'b0};
        4'b1110: bits = '{length: lead_t'(2), above: 1'b0};
        4'b1100: bits = '{length: lead_t'(3), above: 1'b0};
        4'b1000: bits = '{length: lead_t'(4), above: 1'b0};
        4'b0001: bits = '{length: lead_t'(4), above: 1'b1};
        default: begin
        end
      endcase
    end
    return bits;
  endfunction

  // Trailing zeros of a fraction by a tree of halves. Zero gives a count
  // beyond every shift.
  function automatic zeros_t trail_zeros(frac_t value);
    logic   [ZERO_SEARCH_W-1:0] found;
    zeros_t                     count [ZERO_SEARCH_W];
    for (int j = 0; j < ZERO_SEARCH_W; j++) begin
      found[j] = (j < FRAC_W) ? value[j%FRAC_W] : (j == ZERO_SEARCH_W - 1);
      count[j] = '0;
    end
    for (int level = 0; level < ZERO_W; level++) begin
      for (int j = 0; j < (ZERO_SEARCH_W >> (level + 1)); j++) begin
        count[j] = found[2*j] ? count[2*j] : (count[2*j+1] | zeros_t'(1 << level));
        found[j] = found[2*j] || found[2*j+1];
      end
    end
    return count[0];
  endfunction

  function automatic key_t key_max(key_t a, key_t b);
    return (a > b) ? a : b;
  endfunction

  // Block exponent of an MXINT8 maximum key
  function automatic bexp_t int_block_exp(key_t key);
    bexp_t                 exp;
    logic signed [EXP_W:0] raised;
    exp    = {~key[EXP_W-1], key[EXP_W-2:0]};
    raised = (EXP_W + 1)'(exp) + (EXP_W + 1)'(EB_OFFSET);
    if (!key[KEY_W-1]) begin
      return BLOCK_EXP_EMPTY;
    end
    return (raised > (EXP_W + 1)'(FI32_EXP_MAX)) ? FI32_EXP_MAX : bexp_t'(raised);
  endfunction

  // X of an MXFP8 maximum key. The empty key gives the lower limit.
  function automatic bexp_t fp8_block_exp(key_t key);
    logic signed [KEY_W+1:0] x;
    x = (KEY_W + 2)'(key) - (KEY_W + 2)'(FP8_KEY_OFFSET);
    if (x < (KEY_W + 2)'(FI32_EXP_MIN)) begin
      return FI32_EXP_MIN;
    end
    return (x > (KEY_W + 2)'(FI32_EXP_MAX)) ? FI32_EXP_MAX : bexp_t'(x);
  endfunction

  // ==========================================================================
  // Stage K: search keys and value holding
  // ==========================================================================
  logic       last_beat_in;
  logic       fp8_in;
  beat_held_t held_in;
  search_t    search_in     [LANES];
  key_t       key_r         [LANES];
  bits_t      bits_r        [LANES];
  logic       k_valid_r;
  logic       k_last_beat_r;
  row_ctl_t   k_ctl_r;
  logic       k_parity_r;
  logic       parity_r;
  beat_held_t last_values_r;

  assign last_beat_in = (i_beat.beat == beat_idx_t'(LAST_BEAT));
  assign fp8_in       = (i_beat.desc.fmt == OUT_MXFP8);

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      search_in[i] =
          lead_search(ones_magnitude(i_beat.value[i].frac), i_beat.value[i].frac[FRAC_W-1]);
      held_in[i].value = i_beat.value[i];
      held_in[i].lead = search_in[i].lead;
    end
  end

  // The addition of an MXFP8 key waits for stage A, and MXINT8 ignores the
  // bit lengths
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      key_r[i]  <= int_key(i_beat.value[i]);
      bits_r[i] <= fp8_bits(i_beat.value[i].frac, search_in[i]);
    end
    k_last_beat_r <= last_beat_in;
    k_parity_r <= parity_r;
    k_ctl_r <= '{
        row: i_beat.row,
        tile_last: i_beat.last,
        out_addr: i_beat.desc.out_addr,
        masked: i_beat.desc.masked,
        fp8: fp8_in,
        tag: i_beat.desc.tag,
        last_tile: i_beat.desc.last_tile
    };
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && last_beat_in) begin
      last_values_r <= held_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_valid_r <= 1'b0;
      parity_r  <= 1'b0;
    end else begin
      k_valid_r <= i_valid;
      if (i_valid && last_beat_in) begin
        parity_r <= !parity_r;
      end
    end
  end

  // ==========================================================================
  // Stage A: search tree down to two keys
  // ==========================================================================
  key_t     level_key     [   LANES];
  key_t     half_max_r    [TREE_OUT];
  logic     a_valid_r;
  logic     a_last_beat_r;
  row_ctl_t a_ctl_r;
  logic     a_parity_r;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      level_key[i] = key_r[i];
      if (k_ctl_r.fp8) begin
        level_key[i] = !key_r[i][KEY_W-1] ? '0 :
            {1'b0, key_r[i][KEY_W-2:0]} + key_t'(bits_r[i].length) + key_t'(bits_r[i].above);
      end
    end
    for (int level = 0; level < TREE_LEVELS; level++) begin
      for (int i = 0; i < (LANES >> (level + 1)); i++) begin
        level_key[i] = key_max(level_key[2*i], level_key[2*i+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < TREE_OUT; i++) begin
      half_max_r[i] <= level_key[i];
    end
    a_last_beat_r <= k_last_beat_r;
    a_parity_r    <= k_parity_r;
    a_ctl_r       <= k_ctl_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= k_valid_r;
    end
  end

  // ==========================================================================
  // Stage B: tree root and block exponent
  // ==========================================================================
  key_t     beat_key;
  key_t     row_key;
  bexp_t    int_exp;
  bexp_t    fp8_exp;
  key_t     first_key_r;
  bexp_t    block_exp_r;
  gap_t     shift_base_r;
  logic     b_valid_r;
  row_ctl_t b_ctl_r;
  // Read by the two-beat build only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     b_parity_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    beat_key = half_max_r[0];
    for (int i = 1; i < TREE_OUT; i++) begin
      beat_key = key_max(beat_key, half_max_r[i]);
    end
    row_key = beat_key;
    if (DRAIN_BEATS > 1) begin
      row_key = key_max(first_key_r, beat_key);
    end
    int_exp = int_block_exp(row_key);
    fp8_exp = fp8_block_exp(row_key);
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r && !a_last_beat_r) begin
      first_key_r <= beat_key;
    end
    if (a_valid_r && a_last_beat_r) begin
      block_exp_r <= a_ctl_r.fp8 ? fp8_exp : int_exp;
      shift_base_r <= a_ctl_r.fp8 ? gap_t'(fp8_exp) + gap_t'(FP8_BASE_OFFSET) :
          gap_t'(int_exp) + gap_t'(MANT_W);
      b_ctl_r <= a_ctl_r;
      b_parity_r <= a_parity_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r && a_last_beat_r;
    end
  end

  // ==========================================================================
  // Value holding until the row maximum is known
  // ==========================================================================
  // The last beat of a row is shifted three cycles after it arrives and the
  // first beat one cycle later, so a row word leaves five cycles after its
  // last beat (four in a one-beat build). Beats of a row may arrive with
  // gaps, since only the last one starts the schedule. The beat to be
  // shifted is loaded into a register of its own one cycle ahead, so that
  // stage S starts from flops and not from a wide select. Each value is
  // held with the leading one that stage K found for it.
  beat_held_t   load_values;
  beat_values_t s_values_r;
  lead_t        s_lead_r      [LANES];
  logic         first_valid_r;

  if (DRAIN_BEATS > 1) begin : g_two_beats
    beat_held_t first_values_r[2];

    // Two rows can be in flight, so the first beats alternate between two
    // holding registers
    always_ff @(posedge i_clk) begin
      if (i_valid && !last_beat_in) begin
        first_values_r[parity_r] <= held_in;
      end
    end

    assign load_values = (a_valid_r && a_last_beat_r) ? last_values_r : first_values_r[b_parity_r];

    always_ff @(posedge i_clk) begin
      if ((a_valid_r && a_last_beat_r) || b_valid_r) begin
        for (int i = 0; i < LANES; i++) begin
          s_values_r[i] <= load_values[i].value;
          s_lead_r[i]   <= load_values[i].lead;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        first_valid_r <= 1'b0;
      end else begin
        first_valid_r <= b_valid_r;
      end
    end

    // The last beat of the next row comes two cycles after the first at
    // the earliest
    a_one_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(a_valid_r && a_last_beat_r && b_valid_r));
  end else begin : g_one_beat
    // A beat can come every cycle, so it waits one cycle more in a second
    // register while its key is searched
    beat_held_t wait_values_r;

    assign load_values = wait_values_r;

    always_ff @(posedge i_clk) begin
      wait_values_r <= last_values_r;
      for (int i = 0; i < LANES; i++) begin
        s_values_r[i] <= load_values[i].value;
        s_lead_r[i]   <= load_values[i].lead;
      end
    end

    assign first_valid_r = 1'b0;
  end

  // ==========================================================================
  // Stage S: shift to the block exponent
  // ==========================================================================
  // MXINT8 shifts each fraction by Eb - E. MXFP8 keeps four significant
  // bits of a normal result and shifts a subnormal one to steps of
  // 2^(X - 9). Both start from the fraction three places up and shift
  // three places further, so that a tiny MXFP8 fraction is never shifted
  // left.
  // An MXINT8 shift of 29 or more leaves zero, as the limit of 31 does. The
  // leading one of a negative power of two is found one place low, which
  // gives 16 in the binade below and so the same code.
  logic     s_valid;
  logic     s_first;
  part_t    part      [LANES];

  part_t    part_r    [LANES];
  logic     r_valid_r;
  // Read by the two-beat build only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     r_first_r;
  /* verilator lint_on UNUSEDSIGNAL */
  row_ctl_t r_ctl_r;
  bexp_t    r_exp_r;

  assign s_valid = b_valid_r || first_valid_r;
  assign s_first = !b_valid_r;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      gap_t                      gap;
      gap_t                      lead;
      gap_t                      above;
      logic                      normal;
      shift_t                    shift;
      logic signed [2*EXT_W-1:0] wide;
      zeros_t                    zeros;

      gap    = shift_base_r - gap_t'(s_values_r[i].exp);
      lead   = gap_t'(s_lead_r[i]);
      above  = lead - gap;
      normal = b_ctl_r.fp8 && (gap <= lead);
      if (normal) begin
        shift = shift_t'(lead);
      end else begin
        shift = gap[GAP_W-1] ? '0 : (gap > gap_t'(2 ** SHIFT_W - 1)) ? '1 : shift_t'(gap);
      end
      wide = {(EXT_W - MANT_W)'(s_values_r[i].frac), {(EXT_W + MANT_W) {1'b0}}};
      wide = wide >>> shift;
      zeros = trail_zeros(s_values_r[i].frac);

      // Integer part and guard bit. The bits below the guard are found
      // from the trailing zeros, in parallel with the shift.
      part[i].low = wide[EXT_W+:ELEM_W];
      part[i].fits = (wide[2*EXT_W-1:EXT_W+ELEM_W-1] == '0) || (&wide[2*EXT_W-1:EXT_W+ELEM_W-1]);
      part[i].negative = s_values_r[i].frac[FRAC_W-1];
      part[i].guard = wide[EXT_W-1];
      part[i].sticky = (ZERO_W + 1)'(zeros) + (ZERO_W + 1)'(MANT_W + 2) <= (ZERO_W + 1)'(shift);
      part[i].mask = (s_values_r[i] == FI32_MASK);
      part[i].scale = !normal ? '0 : (above >= gap_t'(SCALE_SAT)) ? SCALE_SAT : scale_t'(above);
    end
  end

  always_ff @(posedge i_clk) begin
    part_r    <= part;
    r_first_r <= s_first;
    r_ctl_r   <= b_ctl_r;
    r_exp_r   <= block_exp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= s_valid;
    end
  end

  // ==========================================================================
  // Stage R: round, saturate and assemble the row word
  // ==========================================================================
  logic  [BYTES_W-1:0] beat_bytes;
  logic  [  LANES-1:0] fp8_bad;
  logic  [  LANES-1:0] fp8_saturated;
  logic                row_done;
  word_t               row_word;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [   ELEM_W:0] sum;
      elem_t                     low_limit;
      elem_t                     elem;
      logic        [STEPS_W-1:0] steps;
      logic        [ ELEM_W-1:0] field;
      logic        [ ELEM_W-1:0] code;

      low_limit = r_ctl_r.masked ? ELEM_MIN_MASKED : ELEM_MIN;
      sum = (ELEM_W + 1)'(part_r[i].low) +
            (ELEM_W + 1)'(part_r[i].guard && (part_r[i].sticky || part_r[i].low[0]));
      if (part_r[i].mask) begin
        elem = ELEM_MIN;
      end else if (!part_r[i].fits) begin
        elem = part_r[i].negative ? low_limit : ELEM_MAX;
      end else if (sum > (ELEM_W + 1)'(ELEM_MAX)) begin
        elem = ELEM_MAX;
      end else if (sum < (ELEM_W + 1)'(low_limit)) begin
        elem = low_limit;
      end else begin
        elem = elem_t'(sum);
      end

      // A rounded step count of 16 carries into the next binade by the
      // addition, as the E4M3 code is monotonic in the magnitude
      steps = STEPS_W'(part_r[i].negative ? -sum : sum);
      field = {part_r[i].scale, {MANT_W{1'b0}}} + ELEM_W'(steps);
      fp8_saturated[i] = !part_r[i].mask && (steps != '0) && (field > ELEM_W'(FIELD_MAX));
      if (part_r[i].mask) begin
        code = E4M3_MASK;
      end else if (steps == '0) begin
        code = '0;
      end else if (fp8_saturated[i]) begin
        code = {part_r[i].negative, FIELD_MAX};
      end else begin
        code = {part_r[i].negative, field[FIELD_W-1:0]};
      end
      fp8_bad[i] = (code == 8'h7f) || (code == 8'h80) || ((code == E4M3_MASK) != part_r[i].mask);

      beat_bytes[i*ELEM_W+:ELEM_W] = r_ctl_r.fp8 ? code : elem;
    end
  end

  if (DRAIN_BEATS > 1) begin : g_assemble
    logic [BYTES_W-1:0] high_bytes_r;

    always_ff @(posedge i_clk) begin
      if (r_valid_r && !r_first_r) begin
        high_bytes_r <= beat_bytes;
      end
    end

    assign row_done = r_valid_r && r_first_r;
    assign row_word = {high_bytes_r, beat_bytes};
  end else begin : g_single
    assign row_done = r_valid_r;
    assign row_word = beat_bytes;
  end

  // ==========================================================================
  // Exponent word
  // ==========================================================================
  word_t exp_word_r;
  word_t exp_word;

  always_comb begin
    exp_word                           = exp_word_r;
    exp_word[r_ctl_r.row*EXP_W+:EXP_W] = r_exp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_word_r <= {BLOCK{BLOCK_EXP_EMPTY}};
    end else if (row_done) begin
      exp_word_r <= r_ctl_r.tile_last ? {BLOCK{BLOCK_EXP_EMPTY}} : exp_word;
    end
  end

  assign o_row_valid = row_done;
  assign o_row_addr  = r_ctl_r.out_addr + gaddr_t'(1) + gaddr_t'(r_ctl_r.row);
  assign o_row_word  = row_word;
  assign o_exp_valid = row_done && r_ctl_r.tile_last;
  assign o_exp_addr  = r_ctl_r.out_addr;
  assign o_exp_word  = exp_word;
  assign o_tile_end  = row_done && r_ctl_r.tile_last;
  assign o_tag       = r_ctl_r.tag;
  assign o_last_tile = r_ctl_r.last_tile;

  assign o_busy      = k_valid_r || a_valid_r || b_valid_r || first_valid_r || r_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_one_shift_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(b_valid_r && first_valid_r));

  a_values_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s_valid |-> !$isunknown(s_values_r));

  a_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_done |-> !$isunknown(
      {row_word, o_row_addr, r_exp_r}
  ));

  // MXFP8 writes neither 0x7F nor 0x80, and 0xFF exactly for the mask code
  a_fp8_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r && r_ctl_r.fp8 |-> fp8_bad == '0);

  // X is chosen so that the block maximum fits, unless X is limited to 127
  a_fp8_saturation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r && r_ctl_r.fp8 && (fp8_saturated != '0) |-> r_exp_r == FI32_EXP_MAX);

endmodule
