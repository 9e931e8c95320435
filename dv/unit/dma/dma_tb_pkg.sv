// ============================================================================
// dma_tb_pkg.sv  Shared helpers of the DMA unit testbench
// ============================================================================

// Model code computes in int and longint and updates its own state with
// blocking assignments inside clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package dma_tb_pkg;

  import cpr_pkg::*;

  typedef logic [AXI_ADDR_W-1:0] sys_addr_t;

  // Fetch buffers sit in the top sixteenth of the address space
  localparam sys_addr_t FETCH_BASE = 40'hF0_0000_0000;

  // Contents of system memory that no store has written
  function automatic logic [7:0] init_byte(sys_addr_t addr);
    logic [31:0] h;
    h = addr[31:0] ^ {addr[39:32], 24'h5a3c96} ^ (addr[31:0] >> 13);
    h = h * 32'h9e3779b1;
    return h[31:24] ^ h[15:8];
  endfunction

  typedef struct {
    bit        write;
    bit [1:0]  id;
    sys_addr_t addr;
    bit [1:0]  resp;
  } err_rec_t;

endpackage
