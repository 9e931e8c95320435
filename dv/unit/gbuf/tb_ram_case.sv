// ============================================================================
// tb_ram_case.sv  Random check of both RAM wrappers at one size
// ============================================================================
module tb_ram_case #(
  parameter int WIDTH  = 32,
  parameter int DEPTH  = 64,
  parameter int CYCLES = 4000
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_errors,
  output int   o_checks
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // ==========================================================================
  // Devices
  // ==========================================================================
  logic  sp_ce;
  logic  sp_we;
  addr_t sp_addr;
  word_t sp_wdata;
  word_t sp_rdata;

  logic  tp_re;
  addr_t tp_raddr;
  word_t tp_rdata;
  logic  tp_we;
  addr_t tp_waddr;
  word_t tp_wdata;

  cpr_ram_sp #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_sp (
    .i_clk  (i_clk),
    .i_ce   (sp_ce),
    .i_we   (sp_we),
    .i_addr (sp_addr),
    .i_wdata(sp_wdata),
    .o_rdata(sp_rdata)
  );

  cpr_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_tp (
    .i_clk  (i_clk),
    .i_re   (tp_re),
    .i_raddr(tp_raddr),
    .o_rdata(tp_rdata),
    .i_we   (tp_we),
    .i_waddr(tp_waddr),
    .i_wdata(tp_wdata)
  );

  // ==========================================================================
  // Model and checks
  // ==========================================================================
  word_t sp_model     [DEPTH];
  bit    sp_known     [DEPTH];
  word_t tp_model     [DEPTH];
  bit    tp_known     [DEPTH];
  bit    sp_due;
  bit    sp_due_known;
  word_t sp_expect;
  bit    tp_due;
  bit    tp_due_known;
  word_t tp_expect;
  int    cycle;

  function automatic word_t random_word();
    word_t w;
    for (int i = 0; i < WIDTH; i += 32) begin
      w = (w << 32) | word_t'($urandom);
    end
    return w;
  endfunction

  // The model is sequential code in one clocked process
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (cycle > 0 && !o_done) begin
      // Read data of the previous cycle
      if (sp_due && sp_due_known) begin
        o_checks++;
        if (sp_rdata !== sp_expect) begin
          o_errors++;
          $error("sp %0dx%0d: read %h, expected %h", WIDTH, DEPTH, sp_rdata, sp_expect);
        end
      end
      if (tp_due && tp_due_known) begin
        o_checks++;
        if (tp_rdata !== tp_expect) begin
          o_errors++;
          $error("1r1w %0dx%0d: read %h, expected %h", WIDTH, DEPTH, tp_rdata, tp_expect);
        end
      end

      // Accesses of this cycle, read before write on one address
      sp_due = sp_ce && !sp_we;
      if (sp_due) begin
        sp_due_known = sp_known[sp_addr];
        sp_expect    = sp_model[sp_addr];
      end
      if (sp_ce && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = 1'b1;
      end
      tp_due = tp_re;
      if (tp_due) begin
        tp_due_known = tp_known[tp_raddr];
        tp_expect    = tp_model[tp_raddr];
      end
      if (tp_we) begin
        tp_model[tp_waddr] = tp_wdata;
        tp_known[tp_waddr] = 1'b1;
      end
    end

    // Next accesses, from a small address window half of the time so that
    // reads hit written words and the 1r1w port sees same-address pairs
    sp_ce    <= ($urandom_range(3, 0) != 0);
    sp_we    <= (cycle < CYCLES / 4) ? 1'b1 : ($urandom_range(1, 0) == 0);
    sp_addr  <= addr_t'($urandom_range(DEPTH - 1, 0));
    sp_wdata <= random_word();
    tp_re    <= ($urandom_range(3, 0) != 0);
    tp_we    <= ($urandom_range(1, 0) == 0);
    if ($urandom_range(1, 0) == 0) begin
      addr_t a;
      a = addr_t'($urandom_range(((DEPTH < 4) ? DEPTH : 4) - 1, 0));
      tp_raddr <= a;
      tp_waddr <= ($urandom_range(1, 0) == 0) ? a : addr_t'($urandom_range(DEPTH - 1, 0));
    end else begin
      tp_raddr <= addr_t'($urandom_range(DEPTH - 1, 0));
      tp_waddr <= addr_t'($urandom_range(DEPTH - 1, 0));
    end
    tp_wdata <= random_word();

    if (cycle == CYCLES) begin
      o_done <= 1'b1;
    end
    cycle <= cycle + 1;
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    cycle    = 0;
    o_done   = 1'b0;
    o_errors = 0;
    o_checks = 0;
    sp_due   = 1'b0;
    tp_due   = 1'b0;
    sp_ce    = 1'b0;
    tp_re    = 1'b0;
    tp_we    = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      sp_known[i] = 1'b0;
      tp_known[i] = 1'b0;
    end
  end

endmodule
