// ============================================================================
// cpr_gbuf_age.sv  Age matrix over the gbuf port queue heads
// ============================================================================
module cpr_gbuf_age #(
  parameter int unsigned NUM_PORTS = 12
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic [NUM_PORTS-1:0]                i_arrive,
  output logic [NUM_PORTS-1:0][NUM_PORTS-1:0] o_older
);

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  function automatic matrix_t upper_mask();
    matrix_t mask = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = i + 1; j < NUM_PORTS; j++) begin
        mask[i][j] = 1'b1;
      end
    end
    return mask;
  endfunction

  localparam matrix_t UPPER = upper_mask();

  // older_r[i][j], i < j: head i arrived before head j
  matrix_t older_r;

  // A head that arrives is younger than every head already waiting, and
  // heads that arrive together are ordered by index, lower index older. Only
  // the upper triangle is kept. The lower one is its complement, and the
  // flops below the diagonal stay at their reset value.

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = i + 1; j < NUM_PORTS; j++) begin
          if (i_arrive[i] || i_arrive[j]) begin
            older_r[i][j] <= i_arrive[j];
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (i < j) begin
          o_older[i][j] = older_r[i][j];
        end else if (i > j) begin
          o_older[i][j] = !older_r[j][i];
        end else begin
          o_older[i][j] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_lower_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (older_r & ~UPPER) == '0);

endmodule
