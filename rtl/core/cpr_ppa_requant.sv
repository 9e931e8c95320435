// ============================================================================
// cpr_ppa_requant.sv  FI32 to MXINT8 row requantizer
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
  localparam int unsigned TREE_IN = LANES / 4;
  localparam int unsigned KEY_W = EXP_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned EXT_W = 32;
  localparam int unsigned LAST_BEAT = DRAIN_BEATS - 1;
  localparam int unsigned BYTES_W = LANES * ELEM_W;
  localparam int unsigned ZERO_W = $clog2(FRAC_W + 1);
  localparam int unsigned ZERO_SEARCH_W = 2 ** ZERO_W;

  if (DRAIN_BEATS > 2 || LANES < 4) begin : g_size_check
    $error("the requantizer takes rows of one or two beats of at least four lanes");
  end

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [ZERO_W-1:0] zeros_t;
  typedef logic signed [FRAC_W-1:0] frac_t;
  typedef logic signed [EXT_W-1:0] ext_t;
  typedef logic [DRAIN_BEAT_W-1:0] beat_idx_t;
  typedef fi32_t [LANES-1:0] beat_values_t;

  typedef struct packed {
    row_idx_t row;
    logic     tile_last;
    gaddr_t   out_addr;
    logic     masked;
    tag_t     tag;
    logic     last_tile;
  } row_ctl_t;

  // Rounded element before saturation
  typedef struct packed {
    logic signed [ELEM_W-1:0] low;
    logic                     fits;
    logic                     negative;
    logic                     guard;
    logic                     sticky;
    logic                     mask;
  } part_t;

  localparam bexp_t EB_OFFSET = 8'sd16;
  localparam elem_t ELEM_MAX = 8'sd127;
  localparam elem_t ELEM_MIN = -8'sd128;
  localparam elem_t ELEM_MIN_MASKED = -8'sd127;

  // Search key: live flag over the offset-binary exponent
  function automatic key_t value_key(fi32_t value);
    logic live;
    live = (value != FI32_MASK) && (value.frac != '0);
    return {live, ~value.exp[EXP_W-1], value.exp[EXP_W-2:0]};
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

  // Block exponent of a maximum key
  function automatic bexp_t key_block_exp(key_t key);
    bexp_t                 exp;
    logic signed [EXP_W:0] raised;
    exp    = {~key[EXP_W-1], key[EXP_W-2:0]};
    raised = (EXP_W + 1)'(exp) + (EXP_W + 1)'(EB_OFFSET);
    if (!key[KEY_W-1]) begin
      return BLOCK_EXP_EMPTY;
    end
    return (raised > (EXP_W + 1)'(FI32_EXP_MAX)) ? FI32_EXP_MAX : bexp_t'(raised);
  endfunction

  // ==========================================================================
  // Stage A: first tree levels and value holding
  // ==========================================================================
  logic         last_beat_in;
  key_t         key_in        [  LANES];
  key_t         pair_max      [LANES/2];
  key_t         quad_max_r    [TREE_IN];
  logic         a_valid_r;
  logic         a_last_beat_r;
  row_ctl_t     a_ctl_r;
  logic         a_parity_r;
  logic         parity_r;
  beat_values_t last_values_r;

  assign last_beat_in = (i_beat.beat == beat_idx_t'(LAST_BEAT));

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      key_in[i] = value_key(i_beat.value[i]);
    end
    for (int i = 0; i < LANES / 2; i++) begin
      pair_max[i] = key_max(key_in[2*i], key_in[2*i+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < TREE_IN; i++) begin
      quad_max_r[i] <= key_max(pair_max[2*i], pair_max[2*i+1]);
    end
    a_last_beat_r <= last_beat_in;
    a_parity_r <= parity_r;
    a_ctl_r <= '{
        row: i_beat.row,
        tile_last: i_beat.last,
        out_addr: i_beat.desc.out_addr,
        masked: i_beat.desc.masked,
        tag: i_beat.desc.tag,
        last_tile: i_beat.desc.last_tile
    };
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && last_beat_in) begin
      last_values_r <= i_beat.value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      parity_r  <= 1'b0;
    end else begin
      a_valid_r <= i_valid;
      if (i_valid && last_beat_in) begin
        parity_r <= !parity_r;
      end
    end
  end

  // ==========================================================================
  // Stage B: tree root and block exponent
  // ==========================================================================
  key_t     beat_key;
  bexp_t    beat_exp;
  bexp_t    row_exp;
  bexp_t    first_exp_r;
  bexp_t    block_exp_r;
  logic     b_valid_r;
  row_ctl_t b_ctl_r;
  // Read by the two-beat build only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     b_parity_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    beat_key = quad_max_r[0];
    for (int i = 1; i < TREE_IN; i++) begin
      beat_key = key_max(beat_key, quad_max_r[i]);
    end
    beat_exp = key_block_exp(beat_key);
    row_exp  = beat_exp;
    if (DRAIN_BEATS > 1 && first_exp_r > beat_exp) begin
      row_exp = first_exp_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r && !a_last_beat_r) begin
      first_exp_r <= beat_exp;
    end
    if (a_valid_r && a_last_beat_r) begin
      block_exp_r <= row_exp;
      b_ctl_r     <= a_ctl_r;
      b_parity_r  <= a_parity_r;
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
  // The last beat of a row is shifted two cycles after it arrives and the
  // first beat one cycle later, so a row word leaves four cycles after its
  // last beat (three in a one-beat build). Beats of a row may arrive with
  // gaps, since only the last one starts the schedule. The beat to be
  // shifted is loaded into a register of its own one cycle ahead, so that
  // stage S starts from flops and not from a wide select.
  beat_values_t s_values_r;
  logic         first_valid_r;

  if (DRAIN_BEATS > 1) begin : g_two_beats
    beat_values_t first_values_r[2];

    // Two rows can be in flight, so the first beats alternate between two
    // holding registers
    always_ff @(posedge i_clk) begin
      if (i_valid && !last_beat_in) begin
        first_values_r[parity_r] <= i_beat.value;
      end
    end

    always_ff @(posedge i_clk) begin
      if (a_valid_r && a_last_beat_r) begin
        s_values_r <= last_values_r;
      end else if (b_valid_r) begin
        s_values_r <= first_values_r[b_parity_r];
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
    always_ff @(posedge i_clk) begin
      s_values_r <= last_values_r;
    end

    assign first_valid_r = 1'b0;
  end

  // ==========================================================================
  // Stage S: shift to the block exponent
  // ==========================================================================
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
      logic signed [    EXP_W:0] gap;
      shift_t                    shift;
      logic signed [2*EXT_W-1:0] wide;

      gap = (EXP_W + 1)'(block_exp_r) - (EXP_W + 1)'(s_values_r[i].exp);
      shift = gap[EXP_W] ? '0 : (gap > (EXP_W + 1)'(2 ** SHIFT_W - 1)) ? '1 : shift_t'(gap);
      wide = {ext_t'(s_values_r[i].frac), {EXT_W{1'b0}}};
      wide = wide >>> shift;

      // Integer part and guard bit. The bits below the guard are found
      // from the trailing zeros, in parallel with the shift.
      part[i].low = wide[EXT_W+:ELEM_W];
      part[i].fits = (wide[2*EXT_W-1:EXT_W+ELEM_W-1] == '0) || (&wide[2*EXT_W-1:EXT_W+ELEM_W-1]);
      part[i].negative = s_values_r[i].frac[FRAC_W-1];
      part[i].guard = wide[EXT_W-1];
      part[i].sticky = (ZERO_W + 1)'(trail_zeros(s_values_r[i].frac)) + (ZERO_W + 1)'(2) <=
          (ZERO_W + 1)'(shift);
      part[i].mask = (s_values_r[i] == FI32_MASK);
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
  logic                row_done;
  word_t               row_word;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [ELEM_W:0] sum;
      elem_t                  low_limit;
      elem_t                  elem;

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
      beat_bytes[i*ELEM_W+:ELEM_W] = elem;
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

  assign o_busy      = a_valid_r || b_valid_r || first_valid_r || r_valid_r;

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

endmodule
