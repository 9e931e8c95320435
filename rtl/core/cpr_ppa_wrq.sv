// ============================================================================
// cpr_ppa_wrq.sv  PPA write queue with multi-word push
// ============================================================================
module cpr_ppa_wrq
  import cpr_pkg::*;
#(
  parameter int unsigned DEPTH = 32,
  parameter int unsigned PUSH  = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic   [$clog2(PUSH+1)-1:0] i_push_count,
  input gaddr_t [          PUSH-1:0] i_push_addr,
  input word_t  [          PUSH-1:0] i_push_data,

  output gb_wr_req_t o_req,
  input  logic       i_ready,

  output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned BANK_DEPTH = DEPTH / PUSH;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PCNT_W = $clog2(PUSH + 1);
  localparam int unsigned SLOT_W = $clog2(PUSH);
  localparam int unsigned ENTRY_W = GADDR_W + WORD_W;
  // The RAM wrapper builds up to 4,096 bits of flops and larger RAMs of
  // 32-word macros. A bank that one macro row can hold is given the rows
  // that keep it in macros, because its flops would cost more cells than
  // the macro row. Rows past BANK_DEPTH are never used.
  localparam int unsigned RAM_FLOP_BITS = 4096;
  localparam int unsigned MACRO_WORDS = 32;
  localparam int unsigned RAM_MIN = RAM_FLOP_BITS / ENTRY_W + 1;
  localparam int unsigned RAM_DEPTH = (BANK_DEPTH < RAM_MIN && RAM_MIN <= MACRO_WORDS) ?
                                      RAM_MIN : BANK_DEPTH;
  localparam int unsigned ROW_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;

  if (DEPTH % PUSH != 0 || PUSH < 2 || (PUSH & (PUSH - 1)) != 0) begin : g_check
    $error("the write queue push width must be a power of two that divides the depth");
  end

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  // Entry e lives in bank e mod PUSH at row e / PUSH, so the words of one
  // push go to different banks
  typedef struct packed {
    row_t  row;
    bank_t bank;
  } ptr_t;

  typedef struct packed {
    gaddr_t addr;
    word_t  data;
  } entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(ptr_t ptr);
    return ptr.bank;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ptr_t ptr_add(ptr_t ptr, logic [PCNT_W-1:0] step);
    logic [SLOT_W:0] sum;
    ptr_t            next;
    sum       = (SLOT_W + 1)'(ptr.bank) + (SLOT_W + 1)'(step);
    next.bank = sum[SLOT_W-1:0];
    next.row  = ptr.row;
    if (sum[SLOT_W]) begin
      next.row = (ptr.row == row_t'(BANK_DEPTH - 1)) ? '0 : ptr.row + row_t'(1);
    end
    return next;
  endfunction

  // ==========================================================================
  // Banks
  // ==========================================================================
  // There is no push ready. The producer reserves room before it pushes.
  ptr_t                wr_ptr_r;
  ptr_t                rd_ptr_r;
  count_t              stored_r;
  logic                read;
  logic   [PUSH-1:0]   bank_we;
  row_t   [PUSH-1:0]   bank_waddr;
  entry_t [PUSH-1:0]   bank_wdata;
  entry_t [PUSH-1:0]   bank_rdata;
  bank_t               read_bank_r;
  logic                read_valid_r;

  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int k = 0; k < PUSH; k++) begin
      ptr_t entry;
      entry = ptr_add(wr_ptr_r, PCNT_W'(k));
      if (PCNT_W'(k) < i_push_count) begin
        bank_we[entry.bank]    = 1'b1;
        bank_waddr[entry.bank] = entry.row;
        bank_wdata[entry.bank] = '{addr: i_push_addr[k], data: i_push_data[k]};
      end
    end
  end

  for (genvar b = 0; b < PUSH; b++) begin : g_bank
    cpr_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(RAM_DEPTH)
    ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read && bank_of(rd_ptr_r) == bank_t'(b)),
      .i_raddr(rd_ptr_r.row),
      .o_rdata(bank_rdata[b]),
      .i_we   (bank_we[b]),
      .i_waddr(bank_waddr[b]),
      .i_wdata(bank_wdata[b])
    );
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  // The RAM read takes a cycle, so two entries wait in flops ahead of the
  // port and a read is issued whenever one of them will be free.
  localparam int unsigned OUT_DEPTH   = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [OUT_COUNT_W-1:0] out_count_t;

  entry_t     out_r       [OUT_DEPTH];
  out_count_t out_count_r;
  logic       pop;
  out_count_t out_after;

  assign pop       = (out_count_r != '0) && i_ready;
  assign out_after = out_count_r - out_count_t'(pop) + out_count_t'(read_valid_r);
  assign read      = (stored_r != '0) && (out_after < out_count_t'(OUT_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      read_valid_r <= 1'b0;
      out_count_r  <= '0;
    end else begin
      wr_ptr_r     <= ptr_add(wr_ptr_r, i_push_count);
      rd_ptr_r     <= ptr_add(rd_ptr_r, PCNT_W'(read));
      stored_r     <= stored_r + count_t'(i_push_count) - count_t'(read);
      read_valid_r <= read;
      out_count_r  <= out_after;
    end
  end

  always_ff @(posedge i_clk) begin
    read_bank_r <= bank_of(rd_ptr_r);
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      out_r[0] <= out_r[1];
    end
    if (read_valid_r) begin
      out_r[(out_count_r == out_count_t'(OUT_DEPTH) ||
             (out_count_r == out_count_t'(1) && !pop)) ? 1 : 0] <=
          bank_rdata[read_bank_r];
    end
  end

  assign o_req   = '{valid: out_count_r != '0, addr: out_r[0].addr, data: out_r[0].data};
  assign o_count = stored_r + COUNT_W'(read_valid_r) + COUNT_W'(out_count_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (COUNT_W + 1)'(o_count) + (COUNT_W + 1)'(i_push_count) <= (COUNT_W + 1)'(DEPTH));

  a_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_after <= out_count_t'(OUT_DEPTH));

  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(wr_ptr_r.row) < BANK_DEPTH && int'(rd_ptr_r.row) < BANK_DEPTH);

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_push_count));

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req.valid && !i_ready |=> o_req.valid && $stable(
      o_req
  ));

endmodule
