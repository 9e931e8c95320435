// ============================================================================
// cpr_ppa_share.sv  Share of the table engine between the PPAs
// ============================================================================
module cpr_ppa_share
  import cpr_pkg::*;
(
  // A single core holds the engine alone and reads none of these
  /* verilator lint_off UNUSEDSIGNAL */
  input logic i_clk,
  input logic i_rst_n,

  // Per PPA: function beats waiting or in flight, and full-rate lookups
  // still on their way to the engine
  input logic [NUM_CORES-1:0] i_want,
  input logic [NUM_CORES-1:0] i_full,
  /* verilator lint_on UNUSEDSIGNAL */

  // Per PPA: may take a function beat a cycle, or must wait for the other
  // PPA's full-rate lookups
  output logic [NUM_CORES-1:0] o_alone,
  output logic [NUM_CORES-1:0] o_block
);

  // ==========================================================================
  // Grant
  // ==========================================================================
  // A PPA holds the engine alone from the cycle after it is the only one
  // that wants it, until another PPA wants it. A PPA that does not hold it
  // runs at half rate, which both can do at once, and waits until no other
  // PPA holds it or has full-rate lookups left.
  if (NUM_CORES == 1) begin : g_one
    assign o_alone = 1'b1;
    assign o_block = 1'b0;
  end else begin : g_many
    logic [NUM_CORES-1:0] alone_r;
    logic [NUM_CORES-1:0] others_want;
    logic [NUM_CORES-1:0] others_hold;

    always_comb begin
      for (int c = 0; c < NUM_CORES; c++) begin
        others_want[c] = |(i_want & ~(NUM_CORES'(1) << c));
        others_hold[c] = |((alone_r | i_full) & ~(NUM_CORES'(1) << c));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        alone_r <= '0;
      end else begin
        for (int c = 0; c < NUM_CORES; c++) begin
          alone_r[c] <= i_want[c] && !others_want[c] && (alone_r[c] || alone_r == '0);
        end
      end
    end

    assign o_alone = alone_r;
    assign o_block = others_hold;

`ifndef SYNTHESIS
    a_one_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(alone_r));
`endif
  end

endmodule
