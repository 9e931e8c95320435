// ============================================================================
// dma_gbuf_model.sv  gbuf port model for the DMA unit testbench
// ============================================================================

// Model code computes in int and longint and updates its own state with
// blocking assignments inside clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off PROCASSINIT */
module dma_gbuf_model
  import cpr_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,

  input  gb_wr_req_t  i_wr_req,
  output logic        o_wr_ready,
  output logic        o_wr_done,
  input  gb_rd_req_t  i_rd_req,
  output logic        o_rd_ready,
  output gb_rd_rsp_t  o_rd_rsp
);

  // Settings
  int unsigned wr_ready_pct = 70;
  int unsigned rd_ready_pct = 70;
  int unsigned done_lat_max = 6;

  // Results
  word_t       mem      [gaddr_t];
  int unsigned wr_count [gaddr_t];
  int unsigned rd_grants = 0;
  int unsigned errors = 0;
  longint unsigned cycle;

  typedef struct {
    gaddr_t          addr;
    word_t           data;
    longint unsigned due;
  } pend_t;

  pend_t       wr_q [$];
  pend_t       rd_q [$];
  longint unsigned last_due;

  function automatic word_t rd_word(gaddr_t addr);
    if (mem.exists(addr)) return mem[addr];
    return '0;
  endfunction

  function automatic void clear_log();
    wr_count.delete();
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_ready     <= 1'b0;
      o_wr_done      <= 1'b0;
      o_rd_ready     <= 1'b0;
      o_rd_rsp.valid <= 1'b0;
      wr_q.delete();
      rd_q.delete();
      cycle    = 0;
      last_due = 0;
    end else begin
      cycle++;

      // Writes land in the RAM, in order, when their done pulse is given
      if (i_wr_req.valid && o_wr_ready) begin
        pend_t p;
        p.addr = i_wr_req.addr;
        p.data = i_wr_req.data;
        p.due  = cycle + $urandom_range(done_lat_max, 1);
        if (p.due <= last_due) p.due = last_due + 1;
        last_due = p.due;
        wr_q.push_back(p);
      end
      o_wr_done <= 1'b0;
      if (wr_q.size() != 0 && wr_q[0].due <= cycle) begin
        pend_t p;
        p = wr_q.pop_front();
        mem[p.addr] = p.data;
        if (wr_count.exists(p.addr)) wr_count[p.addr]++;
        else wr_count[p.addr] = 1;
        o_wr_done <= 1'b1;
      end
      o_wr_ready <= $urandom_range(99) < wr_ready_pct;

      // Reads return a fixed latency after the grant
      if (i_rd_req.valid && o_rd_ready) begin
        pend_t p;
        p.addr = i_rd_req.addr;
        p.data = rd_word(i_rd_req.addr);
        p.due  = cycle + GB_RD_LATENCY - 1;
        rd_q.push_back(p);
        rd_grants++;
      end
      o_rd_rsp.valid <= 1'b0;
      if (rd_q.size() != 0 && rd_q[0].due <= cycle) begin
        pend_t p;
        p = rd_q.pop_front();
        o_rd_rsp.valid <= 1'b1;
        o_rd_rsp.data  <= p.data;
      end
      o_rd_ready <= $urandom_range(99) < rd_ready_pct;
    end
  end

endmodule
