// ============================================================================
// cpr_mpa_stat.sv  Stationary tile double buffer
// ============================================================================
module cpr_mpa_stat
  import cpr_pkg::*;
  import cpr_core_pkg::*;
  import cpr_mpa_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Fetched words
  input  logic       [FETCH_WORDS-1:0] i_wr_valid,
  input  fetch_tag_t [FETCH_WORDS-1:0] i_wr_tag,
  input  word_t      [FETCH_WORDS-1:0] i_wr_data,
  input  exp_adj_t   [FETCH_WORDS-1:0] i_wr_adjust,
  output logic                         o_can_write,

  // Issue claims a loaded tile, the swap moves it into the array
  output logic     o_loaded,
  input  logic     i_claim,
  input  logic     i_swap,
  input  row_cnt_t i_swap_lanes,

  // Array operand
  output elem_t   [BLOCK-1:0][BLOCK-1:0] o_elem,
  output op_exp_t [BLOCK-1:0]            o_exp
);

  // Row half of a four-bit word
  localparam int unsigned HALF_W = BLOCK * ELEM4_W;

  typedef logic [BLOCK_W-2:0] pair_idx_t;

  // ==========================================================================
  // Four-bit words to byte rows
  // ==========================================================================
  // A four-bit word holds two rows, which are widened here and written as
  // two rows of bytes, so that the swap copies every format alike. Each
  // source is chosen once per word and row parity, and a row then takes one
  // of the two words.
  word_t [FETCH_WORDS-1:0][1:0] row_src;
  logic  [FETCH_WORDS-1:0]      narrow;

  always_comb begin
    for (int w = 0; w < FETCH_WORDS; w++) begin
      narrow[w] = (i_wr_tag[w].fmt == FMT_MXINT4);
      for (int h = 0; h < 2; h++) begin
        for (int e = 0; e < BLOCK; e++) begin
          logic [ELEM4_W-1:0] code;
          code = i_wr_data[w][h*HALF_W+e*ELEM4_W+:ELEM4_W];
          row_src[w][h][e*ELEM_W+:ELEM_W] = i_wr_tag[w].fp ? e2m1_units(code) :
            elem_t'(elem4_t'(code));
        end
        if (!narrow[w]) begin
          row_src[w][h] = i_wr_data[w];
        end
      end
    end
  end

  // ==========================================================================
  // Shadow tile
  // ==========================================================================
  word_t                                 shadow_exp_r;
  word_t                                 shadow_word_r  [BLOCK];
  exp_adj_t                              shadow_adjust_r[BLOCK];
  logic                                  full_r;
  logic                                  claimed_r;
  logic                                  tile_end;
  logic     [FETCH_WORDS-1:0][BLOCK-1:0] row_hit;

  assign tile_end = (i_wr_valid[0] && i_wr_tag[0].tile_end) ||
                    (i_wr_valid[1] && i_wr_tag[1].tile_end);

  always_comb begin
    for (int w = 0; w < FETCH_WORDS; w++) begin
      row_idx_t body;
      body = row_idx_t'(i_wr_tag[w].index - tile_word_t'(1));
      for (int r = 0; r < BLOCK; r++) begin
        row_hit[w][r] = i_wr_valid[w] && (i_wr_tag[w].index != '0) &&
                        (narrow[w] ? (pair_idx_t'(body) == pair_idx_t'(r / 2)) : (body == row_idx_t'(r)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < FETCH_WORDS; w++) begin
      if (i_wr_valid[w] && i_wr_tag[w].index == '0) begin
        shadow_exp_r <= i_wr_data[w];
      end
      for (int r = 0; r < BLOCK; r++) begin
        if (row_hit[w][r]) begin
          shadow_word_r[r]   <= row_src[w][r%2];
          shadow_adjust_r[r] <= i_wr_adjust[w];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r    <= 1'b0;
      claimed_r <= 1'b0;
    end else begin
      if (i_swap) begin
        full_r    <= 1'b0;
        claimed_r <= 1'b0;
      end else begin
        if (tile_end) begin
          full_r <= 1'b1;
        end
        if (i_claim) begin
          claimed_r <= 1'b1;
        end
      end
    end
  end

  assign o_can_write = !full_r;
  assign o_loaded    = full_r && !claimed_r;

  // ==========================================================================
  // Active tile
  // ==========================================================================
  // Rows beyond the valid lanes are cleared so that their dot products are
  // zero whatever the shadow still holds.
  // The operand exponent X + A of each row is formed here, and the stored X
  // is left as it is.
  elem_t   [BLOCK-1:0][BLOCK-1:0] active_elem_r;
  op_exp_t [BLOCK-1:0]            active_exp_r;
  elem_t   [BLOCK-1:0][BLOCK-1:0] swap_elem;
  op_exp_t [BLOCK-1:0]            swap_exp;

  always_comb begin
    for (int r = 0; r < BLOCK; r++) begin
      for (int e = 0; e < BLOCK; e++) begin
        swap_elem[r][e] = elem_t'(shadow_word_r[r][e*ELEM_W+:ELEM_W]);
        if (row_cnt_t'(r) >= i_swap_lanes) begin
          swap_elem[r][e] = '0;
        end
      end
      swap_exp[r] = op_exp_t'(bexp_t'(shadow_exp_r[r*EXP_W+:EXP_W])) + op_exp_t'(shadow_adjust_r[r]);
      if (row_cnt_t'(r) >= i_swap_lanes) begin
        swap_exp[r] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_swap) begin
      active_elem_r <= swap_elem;
      active_exp_r  <= swap_exp;
    end
  end

  assign o_elem = active_elem_r;
  assign o_exp  = active_exp_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_write_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_wr_valid |-> !full_r);

  a_write_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &i_wr_valid |-> i_wr_tag[0].index != i_wr_tag[1].index && !i_wr_tag[0].tile_end);

  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid[0] |-> i_wr_tag[0].index <= tile_word_t'(BLOCK)) and
    (i_wr_valid[1] |-> i_wr_tag[1].index <= tile_word_t'(BLOCK)));

  for (genvar w = 0; w < FETCH_WORDS; w++) begin : g_assert
    a_narrow_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[w] && narrow[w] |-> i_wr_tag[w].index <= tile_word_t'(BLOCK / 2));

    // Twice an E2M1 element lies within -12 to 12
    for (genvar h = 0; h < 2; h++) begin : g_half
      for (genvar e = 0; e < BLOCK; e++) begin : g_elem
        a_fp4_elem :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_wr_valid[w] && narrow[w] && i_wr_tag[w].fp && i_wr_tag[w].index != '0 |->
            elem_t'(row_src[w][h][e*ELEM_W+:ELEM_W]) >= -elem_t'(12) &&
            elem_t'(row_src[w][h][e*ELEM_W+:ELEM_W]) <= elem_t'(12));
      end
    end

    // A is 0 for the integer formats and -1 for MXFP4
    a_adjust_fixed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[w] && i_wr_tag[w].index != '0 && (!i_wr_tag[w].fp || narrow[w]) |->
        i_wr_adjust[w] == (i_wr_tag[w].fp ? E2M1_ADJUST : exp_adj_t'(0)));
  end

  a_claim_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_loaded);

  a_swap_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> full_r && claimed_r);

  a_swap_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> i_swap_lanes != '0 && i_swap_lanes <= row_cnt_t'(BLOCK));

endmodule
