// ============================================================================
// cpr_cmd_buf.sv  Fetched command buffer ahead of the decoder
// ============================================================================
module cpr_cmd_buf
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
#(
  parameter  int unsigned DEPTH   = 16,
  parameter  int unsigned META_W  = 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Fetcher side
  input  logic                   i_push_valid,
  input  cmd_raw_t               i_push_cmd,
  input  logic     [ META_W-1:0] i_push_meta,
  output logic     [COUNT_W-1:0] o_free,

  // Decoder side
  output logic                  o_valid,
  input  logic                  i_ready,
  output cmd_raw_t              o_cmd,
  output logic     [META_W-1:0] o_meta
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WIDTH = CMD_W + META_W;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  // The RAM output is the head entry. When the decoder does not take it, the
  // same entry is read again, because macro read data is held for one cycle
  // only. The next read address therefore depends on this cycle's ready,
  // which comes late from the issue stage. The read enable does not wait
  // for it: the macros read whenever the buffer holds an entry, and a read
  // past the last entry is dropped by out_valid_r.
  ptr_t   wr_ptr_r;
  ptr_t   rd_ptr_r;
  count_t count_r;
  logic   out_valid_r;
  logic   pop;
  logic   read;
  logic   fill;
  ptr_t   read_addr;
  count_t count_after_pop;

  assign pop             = out_valid_r && i_ready;
  assign count_after_pop = count_r - count_t'(pop);
  assign fill            = count_after_pop != '0;
  assign read            = count_r != '0;
  assign read_addr       = pop ? rd_ptr_r + ptr_t'(1) : rd_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      out_valid_r <= 1'b0;
    end else begin
      if (i_push_valid) begin
        wr_ptr_r <= wr_ptr_r + ptr_t'(1);
      end
      rd_ptr_r    <= read_addr;
      count_r     <= count_after_pop + count_t'(i_push_valid);
      out_valid_r <= fill;
    end
  end

  assign o_free  = count_t'(DEPTH) - count_r;
  assign o_valid = out_valid_r;

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [WIDTH-1:0] rdata;

  cpr_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_ram (
    .i_clk  (i_clk),
    .i_re   (read),
    .i_raddr(read_addr),
    .o_rdata(rdata),
    .i_we   (i_push_valid),
    .i_waddr(wr_ptr_r),
    .i_wdata({i_push_meta, i_push_cmd})
  );

  assign o_cmd  = rdata[CMD_W-1:0];
  assign o_meta = rdata[WIDTH-1:CMD_W];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid |-> count_after_pop < count_t'(DEPTH));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(DEPTH));

  a_read_for_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill |-> read);

  a_valid_means_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> count_r != '0);

  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
    i_push_valid
  ) && !$isunknown(
    i_ready
  ));

endmodule
