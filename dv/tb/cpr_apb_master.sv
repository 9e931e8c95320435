// ============================================================================
// cpr_apb_master.sv  APB4 master bus-functional model
// ============================================================================
module cpr_apb_master #(
  parameter int unsigned ADDR_W  = 12,
  parameter int unsigned DATA_W  = 32,
  parameter int unsigned TIMEOUT = 64
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  output logic                o_psel,
  output logic                o_penable,
  output logic                o_pwrite,
  output logic [ADDR_W-1:0]   o_paddr,
  output logic [DATA_W-1:0]   o_pwdata,
  output logic [DATA_W/8-1:0] o_pstrb,
  output logic [2:0]          o_pprot,
  input  logic                i_pready,
  input  logic [DATA_W-1:0]   i_prdata,
  input  logic                i_pslverr
);

  localparam int unsigned DRIVE_DELAY = 1;

  // Every access must end with exactly this many wait states
  int unsigned wait_states = 1;
  bit          check_waits = 1'b1;
  int unsigned accesses    = 0;
  int unsigned errors      = 0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  function automatic void report(input string msg);
    errors++;
    $error("cpr_apb_master: %s", msg);
  endfunction

  // ==========================================================================
  // Transfers
  // ==========================================================================
  // Every task is entered in the cycle after a rising edge and returns in
  // the cycle after the edge that ends its access, so calls can run back to
  // back and the setup phase of the first one falls in the cycle of the
  // call. Outputs change a short delay after the edge rather than by
  // nonblocking assignment, because the end of one access and the start of
  // the next assign the same signals in one time step.
  task automatic access(input bit write, input logic [ADDR_W-1:0] addr,
                        input logic [DATA_W-1:0] wdata, input logic [DATA_W/8-1:0] strb,
                        output logic [DATA_W-1:0] rdata, output logic err);
    int unsigned waits;
    #DRIVE_DELAY;
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : '0;
    o_pstrb   = write ? strb : '0;
    o_pprot   = 3'b000;
    @(posedge i_clk);
    #DRIVE_DELAY;
    o_penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge i_clk);
      if ($isunknown(i_pready)) report($sformatf("PREADY is X at 0x%03h", addr));
      if (i_pready === 1'b1) break;
      waits++;
      if (waits > TIMEOUT) begin
        $fatal(1, "cpr_apb_master: no PREADY within %0d cycles at 0x%03h", TIMEOUT, addr);
      end
    end
    rdata = i_prdata;
    err   = i_pslverr;
    if ($isunknown(err)) report($sformatf("PSLVERR is X at 0x%03h", addr));
    if (!write && !err && $isunknown(rdata)) begin
      report($sformatf("PRDATA has X at 0x%03h: %h", addr, rdata));
    end
    if (check_waits && waits != wait_states) begin
      report($sformatf("%0d wait states at 0x%03h, expected %0d", waits, addr, wait_states));
    end
    #DRIVE_DELAY;
    o_psel    = 1'b0;
    o_penable = 1'b0;
    accesses++;
  endtask

  task automatic apb_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                           output logic err);
    logic [DATA_W-1:0] unused;
    access(1'b1, addr, data, '1, unused, err);
  endtask

  task automatic apb_write_strb(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                                input logic [DATA_W/8-1:0] strb, output logic err);
    logic [DATA_W-1:0] unused;
    access(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                          output logic err);
    access(1'b0, addr, '0, '0, data, err);
  endtask

  // Hold an access phase open for the given cycles without waiting for
  // PREADY, used while the slave is in reset.
  task automatic hold_access(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                             input int unsigned cycles);
    #DRIVE_DELAY;
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = 1'b1;
    o_paddr   = addr;
    o_pwdata  = data;
    o_pstrb   = '1;
    @(posedge i_clk);
    #DRIVE_DELAY;
    o_penable = 1'b1;
    repeat (cycles) @(posedge i_clk);
    #DRIVE_DELAY;
    o_psel    = 1'b0;
    o_penable = 1'b0;
  endtask

  task automatic idle();
    #DRIVE_DELAY;
    o_psel    = 1'b0;
    o_penable = 1'b0;
  endtask

  // ==========================================================================
  // Slave checks
  // ==========================================================================
  property p_no_x_ready;
    @(posedge i_clk) disable iff (!i_rst_n) (o_psel && o_penable) |-> !$isunknown(i_pready);
  endproperty
  a_no_x_ready: assert property (p_no_x_ready)
    else report($sformatf("PREADY unknown in an access phase"));

endmodule
