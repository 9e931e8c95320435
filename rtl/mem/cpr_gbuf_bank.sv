// ============================================================================
// cpr_gbuf_bank.sv  One gbuf bank with its request register
// ============================================================================
module cpr_gbuf_bank
  import cpr_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 12,
  parameter int unsigned NUM_WRITERS = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // Grant stage, writers first in port order
  input logic [NUM_PORTS-1:0]                 i_grant,
  input logic [NUM_PORTS-1:0][BANK_ROW_W-1:0] i_row,

  // Data of the writes granted in the previous cycle
  input word_t [NUM_WRITERS-1:0] i_wdata,

  // Read data, one cycle after the access
  output word_t o_rdata
);

  // ==========================================================================
  // Grant multiplexer
  // ==========================================================================
  logic [BANK_ROW_W-1:0] row_nxt;

  always_comb begin
    row_nxt = '0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      row_nxt |= i_row[k] & {BANK_ROW_W{i_grant[k]}};
    end
  end

  // ==========================================================================
  // Access register
  // ==========================================================================
  logic                   access_r;
  logic [NUM_WRITERS-1:0] writer_r;
  logic [ BANK_ROW_W-1:0] row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= 1'b0;
    end else begin
      access_r <= |i_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    writer_r <= i_grant[NUM_WRITERS-1:0];
    row_r    <= row_nxt;
  end

  // Write data comes from the writers' queue places, so that the banks need
  // no data register of their own.
  word_t wdata;

  always_comb begin
    wdata = '0;
    for (int w = 0; w < NUM_WRITERS; w++) begin
      wdata |= i_wdata[w] & {WORD_W{writer_r[w]}};
    end
  end

  // ==========================================================================
  // Bank RAM
  // ==========================================================================
  cpr_ram_sp #(
    .WIDTH(WORD_W),
    .DEPTH(BANK_WORDS)
  ) u_ram (
    .i_clk  (i_clk),
    .i_ce   (access_r),
    .i_we   (|writer_r),
    .i_addr (row_r),
    .i_wdata(wdata),
    .o_rdata(o_rdata)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));

endmodule
