// ============================================================================
// cpr_ram_1r1w.sv  One-read one-write RAM wrapper, flops or macros
// ============================================================================
module cpr_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 32,
  // Macros also below the flop limit of 4,096 bits
  parameter bit          MACRO = (WIDTH * DEPTH > 4096),

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk,

  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [ WIDTH-1:0] o_rdata,

  input logic              i_we,
  input logic [ADDR_W-1:0] i_waddr,
  input logic [ WIDTH-1:0] i_wdata
);

  // ==========================================================================
  // Macro grid
  // ==========================================================================
  if (MACRO) begin : g_macro
    // verilog_format: off
    localparam int unsigned MACRO_BITS   = 46;
    localparam int unsigned MACRO_WORDS  = 32;
    localparam int unsigned MACRO_ADDR_W = 5;
    localparam int unsigned COLS         = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned ROWS         = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W        = COLS * MACRO_BITS;
    // verilog_format: on

    typedef logic [ROW_W-1:0] row_t;

    // Pad bits above WIDTH are masked off on write and never read back
    localparam logic [PAD_W-1:0] WMASK = PAD_W'({WIDTH{1'b1}});

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    row_t                    rrow;
    row_t                    wrow;
    logic [       PAD_W-1:0] wdata_pad;
    // Pad bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       PAD_W-1:0] rdata_row   [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
      assign rrow        = row_t'(i_raddr[ADDR_W-1:MACRO_ADDR_W]);
      assign wrow        = row_t'(i_waddr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(i_raddr);
      assign macro_waddr = MACRO_ADDR_W'(i_waddr);
      assign rrow        = '0;
      assign wrow        = '0;
    end

    assign wdata_pad = PAD_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = i_re && (rrow == row_t'(r));
      assign row_we = i_we && (wrow == row_t'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .ren_in   (row_re),
          .raddr_in (macro_raddr),
          .rdata_out(rdata_row[r][c*MACRO_BITS+:MACRO_BITS]),
          .wclk     (i_clk),
          .wen_in   (row_we),
          .waddr_in (macro_waddr),
          .wdata_in (wdata_pad[c*MACRO_BITS+:MACRO_BITS]),
          .wmask_in (WMASK[c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Read data is valid in the cycle after a read and undefined otherwise.
    // A read and a write of one address in one cycle return the old data.
    if (ROWS > 1) begin : g_row_mux
      row_t rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rd_row_r <= rrow;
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
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(
      i_raddr
  ) && (ADDR_W + 1)'(i_raddr) < (ADDR_W + 1)'(DEPTH));

  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(
      i_waddr
  ) && (ADDR_W + 1)'(i_waddr) < (ADDR_W + 1)'(DEPTH));

endmodule
