// ============================================================================
// cpr_gbuf_arb.sv  Oldest-first arbiter of one gbuf bank
// ============================================================================
module cpr_gbuf_arb #(
  parameter int unsigned NUM_PORTS = 12
) (
  input  logic [NUM_PORTS-1:0]                i_req,
  input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] i_older,
  output logic [NUM_PORTS-1:0]                o_grant
);

  // A requester wins when it is older than every other requester. The age
  // order is total over the waiting heads, so exactly one wins.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_grant[i] = i_req[i];
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (j != i) begin
          o_grant[i] = o_grant[i] && (!i_req[j] || i_older[i][j]);
        end
      end
    end
  end

endmodule
