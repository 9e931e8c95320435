// ============================================================================
// cpr_ram_sp.sv  Single-port RAM wrapper, flops or SRAM macros
// ============================================================================
module cpr_ram_sp #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned MAX_FLOP = 4096;

  // ==========================================================================
  // Macro grid
  // ==========================================================================
  if (WIDTH * DEPTH > MAX_FLOP) begin : g_macro
    // verilog_format: off
    localparam int unsigned MACRO_BITS   = 256;
    localparam int unsigned MACRO_WORDS  = 256;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned COLS         = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned ROWS         = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W        = COLS * MACRO_BITS;
    // verilog_format: on

    typedef logic [ROW_W-1:0] row_t;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    row_t                    row;
    logic [       PAD_W-1:0] wdata_pad;
    // Pad bits above WIDTH in the last column are written as zero and never
    // read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       PAD_W-1:0] rdata_row  [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row        = row_t'(i_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign row        = '0;
    end

    assign wdata_pad = PAD_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_ce;

      assign row_ce = i_ce && (row == row_t'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (row_ce),
          .we_in  (i_we),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MACRO_BITS+:MACRO_BITS]),
          .rd_out (rdata_row[r][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Read data is valid in the cycle after a read and undefined otherwise
    if (ROWS > 1) begin : g_row_mux
      row_t rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_ce && !i_we) begin
          rd_row_r <= row;
        end
      end

      always_comb begin
        o_rdata = '0;
        for (int r = 0; r < ROWS; r++) begin
          if (rd_row_r == row_t'(r)) begin
            o_rdata = rdata_row[r][WIDTH-1:0];
          end
        end
      end
    end else begin : g_one_row_out
      assign o_rdata = rdata_row[0][WIDTH-1:0];
    end

    // ==========================================================================
    // Flop array
    // ==========================================================================
  end else begin : g_flop
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_x_ctrl :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}));

  a_addr_range :
  assert property (@(posedge i_clk) i_ce |-> (ADDR_W + 1)'(i_addr) < (ADDR_W + 1)'(DEPTH));

endmodule
