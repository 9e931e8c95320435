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
  output logic                         o_can_write,

  // Issue claims a loaded tile, the swap moves it into the array
  output logic     o_loaded,
  input  logic     i_claim,
  input  logic     i_swap,
  input  op_fmt_e  i_swap_fmt,
  input  row_cnt_t i_swap_lanes,

  // Array operand
  output elem_t [BLOCK-1:0][BLOCK-1:0] o_elem,
  output bexp_t [BLOCK-1:0]            o_exp
);

  // Row half of an MXINT4 word
  localparam int unsigned HALF_W = BLOCK * ELEM4_W;

  // ==========================================================================
  // Shadow tile
  // ==========================================================================
  word_t shadow_exp_r;
  word_t shadow_word_r[BLOCK];
  logic  full_r;
  logic  claimed_r;
  logic  tile_end;

  assign tile_end = (i_wr_valid[0] && i_wr_tag[0].tile_end) ||
                    (i_wr_valid[1] && i_wr_tag[1].tile_end);

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < FETCH_WORDS; w++) begin
      if (i_wr_valid[w]) begin
        if (i_wr_tag[w].index == '0) begin
          shadow_exp_r <= i_wr_data[w];
        end else begin
          shadow_word_r[row_idx_t'(i_wr_tag[w].index-tile_word_t'(1))] <= i_wr_data[w];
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
  elem_t [BLOCK-1:0][BLOCK-1:0] active_elem_r;
  bexp_t [BLOCK-1:0]            active_exp_r;
  elem_t [BLOCK-1:0][BLOCK-1:0] swap_elem;
  bexp_t [BLOCK-1:0]            swap_exp;

  always_comb begin
    for (int r = 0; r < BLOCK; r++) begin
      for (int e = 0; e < BLOCK; e++) begin
        if (i_swap_fmt == FMT_MXINT4) begin
          swap_elem[r][e] = elem_t'(elem4_t'(shadow_word_r[r/2][(r%2)*HALF_W+e*ELEM4_W+:ELEM4_W]));
        end else begin
          swap_elem[r][e] = elem_t'(shadow_word_r[r][e*ELEM_W+:ELEM_W]);
        end
        if (row_cnt_t'(r) >= i_swap_lanes) begin
          swap_elem[r][e] = '0;
        end
      end
      swap_exp[r] = (row_cnt_t'(r) < i_swap_lanes) ? bexp_t'(shadow_exp_r[r*EXP_W+:EXP_W]) : '0;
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

  a_claim_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_loaded);

  a_swap_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> full_r && claimed_r);

  a_swap_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> i_swap_lanes != '0 && i_swap_lanes <= row_cnt_t'(BLOCK));

endmodule
