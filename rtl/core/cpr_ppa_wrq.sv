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
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PCNT_W = $clog2(PUSH + 1);
  localparam int unsigned SLOT_W = (PUSH > 1) ? $clog2(PUSH) : 1;
  localparam int unsigned ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned ENTRY_W = GADDR_W + WORD_W;

  if (DEPTH % PUSH != 0 || (DEPTH & (DEPTH - 1)) != 0 || (PUSH & (PUSH - 1)) != 0) begin : g_check
    $error("the write queue depth and push width must be powers of two");
  end

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    gaddr_t addr;
    word_t  data;
  } entry_t;

  // Entry e lives in bank e mod PUSH, so the words of one push go to
  // different banks
  function automatic bank_t bank_of(ptr_t ptr);
    return bank_t'(ptr % PTR_W'(PUSH));
  endfunction

  function automatic row_t row_of(ptr_t ptr);
    return row_t'(ptr / PTR_W'(PUSH));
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
      entry = wr_ptr_r + ptr_t'(k);
      if (PCNT_W'(k) < i_push_count) begin
        bank_we[bank_of(entry)]    = 1'b1;
        bank_waddr[bank_of(entry)] = row_of(entry);
        bank_wdata[bank_of(entry)] = '{addr: i_push_addr[k], data: i_push_data[k]};
      end
    end
  end

  for (genvar b = 0; b < PUSH; b++) begin : g_bank
    cpr_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(BANK_DEPTH)
    ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read && bank_of(rd_ptr_r) == bank_t'(b)),
      .i_raddr(row_of(rd_ptr_r)),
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
  entry_t     out_r     [2];
  logic [1:0] out_count_r;
  logic       pop;
  logic [1:0] out_after;

  assign pop       = (out_count_r != '0) && i_ready;
  assign out_after = out_count_r - 2'(pop) + 2'(read_valid_r);
  assign read      = (stored_r != '0) && (out_after < 2'd2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      read_valid_r <= 1'b0;
      out_count_r  <= '0;
    end else begin
      wr_ptr_r     <= wr_ptr_r + ptr_t'(i_push_count);
      rd_ptr_r     <= rd_ptr_r + ptr_t'(read);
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
      out_r[(out_count_r == 2'd2 || (out_count_r == 2'd1 && !pop)) ? 1 : 0] <=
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_after <= 2'd2);

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_push_count));

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req.valid && !i_ready |=> o_req.valid && $stable(
      o_req
  ));

endmodule
