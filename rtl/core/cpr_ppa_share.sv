// ============================================================================
// cpr_ppa_share.sv  Share of the table engine between the PPAs
// ============================================================================
module cpr_ppa_share
  import cpr_pkg::*;
  import cpr_ppa_pkg::*;
(
  // A single core holds the engine alone and reads none of these
  /* verilator lint_off UNUSEDSIGNAL */
  input logic i_clk,
  input logic i_rst_n,

  // Per PPA: function beats waiting or in flight, lookups taken alone still
  // on their way to the engine, and the next function beat runs after
  // rotary
  input logic [NUM_CORES-1:0] i_want,
  input logic [NUM_CORES-1:0] i_full,
  input logic [NUM_CORES-1:0] i_post,
  /* verilator lint_on UNUSEDSIGNAL */

  // Per PPA: holds the engine alone, or may not take a function beat now
  output logic [NUM_CORES-1:0] o_alone,
  output logic [NUM_CORES-1:0] o_block
);

  // ==========================================================================
  // Grant
  // ==========================================================================
  // A PPA holds the engine alone while no other PPA wants it or has lookups
  // taken alone left, and then takes a beat every other cycle. Otherwise
  // PPAs take turns of two cycles at the engine: PPA c presents its groups
  // in the cycles where the phase counter, moved by the extra lane stages
  // of a beat after rotary, is 2c and 2c + 1. It also waits until the other
  // PPA's lookups taken alone have reached the engine.
  if (NUM_CORES == 1) begin : g_one
    assign o_alone = 1'b1;
    assign o_block = 1'b0;
  end else if (NUM_CORES == 2) begin : g_two
    // Two cycles a turn for each PPA
    localparam int unsigned PHASE_W = $clog2(2 * NUM_CORES);

    typedef logic [PHASE_W-1:0] phase_t;

    localparam phase_t POST_SHIFT = phase_t'(LANE_LAT - COMB_AT);

    phase_t               phase_r;
    logic [NUM_CORES-1:0] in_turn;

    always_comb begin
      for (int c = 0; c < 2; c++) begin
        o_alone[c] = !i_want[1-c] && !i_full[1-c];
        in_turn[c] = (phase_r + (i_post[c] ? POST_SHIFT : '0)) == phase_t'(2 * c);
        o_block[c] = i_full[1-c] || !in_turn[c];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        phase_r <= '0;
      end else begin
        phase_r <= phase_r + phase_t'(1);
      end
    end

`ifndef SYNTHESIS
    // Lookups taken alone by both PPAs would meet at the engine
    a_one_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&i_full));
`endif
  end else begin : g_unsupported
    $error("cpr_ppa_share: one or two cores only");
  end

endmodule
