// ============================================================================
// cpr_cmd_decode_span.sv  End words and gbuf regions of the spans
// ============================================================================
module cpr_cmd_decode_span
  import cpr_pkg::*;
  import cpr_cmd_decode_pkg::*;
(
  input logic i_clk,

  // Spans of stage A
  input logic  i_p_load,
  input logic  i_b_load,
  input span_t i_span  [NUM_SPANS],

  // Stage B
  output logic   [NUM_SPANS-1:0] o_rd,
  output logic   [NUM_SPANS-1:0] o_wr,
  output logic   [NUM_SPANS-1:0] o_over,
  output logic   [ REGION_W-1:0] o_lo       [NUM_SPANS],
  output logic   [ REGION_W-1:0] o_hi       [NUM_SPANS],
  output gaddr_t                 o_src_first,
  output gaddr_t                 o_src_last,
  output gaddr_t                 o_dst_first,
  output gaddr_t                 o_dst_last
);

  // ==========================================================================
  // Span widths
  // ==========================================================================
  localparam int unsigned PROD_W = 32;
  localparam int unsigned END_W = PROD_W + 2;
  localparam int unsigned TOP_W = 17;
  localparam int unsigned PIECE_W = 4;
  localparam int unsigned PIECES = 16 / PIECE_W;
  localparam int unsigned PART_W = SPAN_W + PIECE_W;

  typedef struct packed {
    logic                          rd;
    logic                          wr;
    logic [SPAN_W-1:0]                   base;
    logic [TOP_W-1:0]              top;
    logic [PIECES-1:0][PART_W-1:0] part_a;
    logic [PIECES-1:0][PART_W-1:0] part_b;
  } span_a_t;

  typedef struct packed {
    logic                rd;
    logic                wr;
    logic                over;
    logic [REGION_W-1:0] lo;
    logic [REGION_W-1:0] hi;
  } span_b_t;

  // ==========================================================================
  // Stage P: span products
  // ==========================================================================
  // Each 16x16 product is formed as four 16x4 pieces, which stage B adds.
  // Two 16x8 halves left the stage with under 40 ps of slack.
  span_a_t p_span_r[NUM_SPANS];

  always_ff @(posedge i_clk) begin
    if (i_p_load) begin
      for (int i = 0; i < NUM_SPANS; i++) begin
        p_span_r[i].rd   <= i_span[i].rd;
        p_span_r[i].wr   <= i_span[i].wr;
        p_span_r[i].base <= i_span[i].base;
        p_span_r[i].top  <= TOP_W'(i_span[i].base) + TOP_W'(i_span[i].size) - TOP_W'(1);
        for (int q = 0; q < PIECES; q++) begin
          p_span_r[i].part_a[q] <= PART_W'(i_span[i].count_a_m1) *
                                   PART_W'(i_span[i].pitch_a[q*PIECE_W+:PIECE_W]);
          p_span_r[i].part_b[q] <= PART_W'(i_span[i].count_b_m1) *
                                   PART_W'(i_span[i].pitch_b[q*PIECE_W+:PIECE_W]);
        end
      end
    end
  end

  // ==========================================================================
  // Stage B: ends and limit compare
  // ==========================================================================
  span_b_t b_span_r[NUM_SPANS];
  gaddr_t b_src_lo_r;
  gaddr_t b_src_hi_r;
  gaddr_t b_dst_lo_r;
  gaddr_t b_dst_hi_r;

  always_ff @(posedge i_clk) begin
    if (i_b_load) begin
      for (int i = 0; i < NUM_SPANS; i++) begin
        logic [END_W-1:0] span_end;
        span_end = END_W'(p_span_r[i].top);
        for (int q = 0; q < PIECES; q++) begin
          span_end = span_end + (END_W'(p_span_r[i].part_a[q]) << (q * PIECE_W)) +
                                (END_W'(p_span_r[i].part_b[q]) << (q * PIECE_W));
        end
        b_span_r[i].rd   <= p_span_r[i].rd;
        b_span_r[i].wr   <= p_span_r[i].wr;
        b_span_r[i].over <= span_end >= END_W'(GBUF_WORDS);
        b_span_r[i].lo   <= p_span_r[i].base[GADDR_W-1-:REGION_W];
        b_span_r[i].hi   <= span_end[GADDR_W-1-:REGION_W];
        // Word ranges of a TMU source and destination. A range that is
        // truncated here also lies beyond the gbuf, which is malformed.
        if (i == SPAN_IN0) begin
          b_src_lo_r <= gaddr_t'(p_span_r[i].base);
          b_src_hi_r <= gaddr_t'(span_end);
        end
        if (i == SPAN_OUT0) begin
          b_dst_lo_r <= gaddr_t'(p_span_r[i].base);
          b_dst_hi_r <= gaddr_t'(span_end);
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_SPANS; i++) begin : g_out
    assign o_rd[i]   = b_span_r[i].rd;
    assign o_wr[i]   = b_span_r[i].wr;
    assign o_over[i] = b_span_r[i].over;
    assign o_lo[i]   = b_span_r[i].lo;
    assign o_hi[i]   = b_span_r[i].hi;
  end

  assign o_src_first = b_src_lo_r;
  assign o_src_last  = b_src_hi_r;
  assign o_dst_first = b_dst_lo_r;
  assign o_dst_last  = b_dst_hi_r;

endmodule
