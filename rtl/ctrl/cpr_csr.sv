// ============================================================================
// cpr_csr.sv  APB4 registers, interrupts and error log
// ============================================================================
module cpr_csr
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    // Protection attributes are ignored by the register map
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_PROT_W-1:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Rings
    output ring_cfg_t                     o_ring_cfg      [NUM_RINGS],
    input  ring_status_t                  i_ring_status   [NUM_RINGS],
    output logic         [ NUM_RINGS-1:0] o_ring_ptr_load,
    output logic         [RING_PTR_W-1:0] o_ring_ptr_value,
    output logic                          o_host_abort,

    // Events
    input logic       [NUM_RINGS-1:0] i_job_done,
    input logic                       i_fence_irq,
    input logic                       i_err_valid,
    input err_entry_t                 i_err_entry,

    // Sync counters
    input  logic [NUM_SYNC_IDS*SYNC_CNT_W-1:0] i_sync_count,
    output logic                               o_sync_wr_valid,
    output logic [              SYNC_ID_W-1:0] o_sync_wr_id,
    output logic [             SYNC_CNT_W-1:0] o_sync_wr_data,
    input  logic                               i_sync_out_empty,

    // Activity
    input logic [NUM_ENGINES-1:0] i_engine_busy,
    input logic [NUM_ENGINES-1:0] i_engine_stall,
    input logic                   i_idle,

    output logic o_irq
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4350_5231;

  localparam logic [APB_ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] A_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] A_CONTROL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] A_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] A_ERR_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] A_ERR_BASE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] A_RING_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] A_SYNC_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] A_CNT_BASE = 12'h300;

  // Offsets inside a ring's 32-byte window
  localparam int unsigned RING_OFS_W = 5;
  localparam logic [RING_OFS_W-1:0] R_BASE_LO = 5'h00;
  localparam logic [RING_OFS_W-1:0] R_BASE_HI = 5'h04;
  localparam logic [RING_OFS_W-1:0] R_SIZE = 5'h08;
  localparam logic [RING_OFS_W-1:0] R_TAIL = 5'h0c;
  localparam logic [RING_OFS_W-1:0] R_FETCH = 5'h10;
  localparam logic [RING_OFS_W-1:0] R_ENABLE = 5'h14;
  localparam logic [RING_OFS_W-1:0] R_JOBS = 5'h18;

  // Fields of the CONFIG register
  localparam int unsigned CFG_BLOCK_W = 8;
  localparam int unsigned CFG_CORES_W = 4;
  localparam int unsigned CFG_BANKS_W = 8;
  localparam int unsigned CFG_RINGS_W = 4;

  // Error log and activity counter windows
  localparam int unsigned ERR_DEPTH = 4;
  localparam int unsigned ERR_IDX_W = $clog2(ERR_DEPTH);
  localparam int unsigned ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam int unsigned ERR_OFS_W = 4;
  localparam int unsigned ERR_RING_W = 2;
  localparam int unsigned CNT_OFS_W = 4;
  localparam int unsigned IRQ_W = 2 + NUM_RINGS;
  localparam int unsigned CNT_W = 48;
  localparam int unsigned CNT_HI_W = CNT_W - 32;
  localparam int unsigned ENG_IDX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int unsigned IRQ_ERR = 0;
  localparam int unsigned IRQ_FENCE = 1;
  localparam int unsigned IRQ_JOB0 = 2;
  localparam int unsigned ERR_CLR_BIT = 31;

  // ==========================================================================
  // State
  // ==========================================================================
  logic                         pready_r;
  logic       [ APB_DATA_W-1:0] prdata_r;
  logic                         pslverr_r;

  logic                         ring_enable_r   [   NUM_RINGS];
  logic       [ AXI_ADDR_W-1:0] ring_base_r     [   NUM_RINGS];
  logic       [RING_SIZE_W-1:0] ring_size_r     [   NUM_RINGS];
  logic       [ RING_PTR_W-1:0] ring_tail_r     [   NUM_RINGS];
  logic                         ring_stopped_r  [   NUM_RINGS];

  logic       [      IRQ_W-1:0] irq_status_r;
  logic       [      IRQ_W-1:0] irq_enable_r;
  logic                         irq_r;

  err_entry_t                   err_log_r       [   ERR_DEPTH];
  logic       [  ERR_CNT_W-1:0] err_count_r;
  logic                         err_overflow_r;

  // Padded to a power of two so that every index reads a defined entry
  logic       [      CNT_W-1:0] busy_cnt_r      [2**ENG_IDX_W];
  logic       [      CNT_W-1:0] stall_cnt_r     [2**ENG_IDX_W];
  logic       [   CNT_HI_W-1:0] busy_hi_r       [2**ENG_IDX_W];
  logic       [   CNT_HI_W-1:0] stall_hi_r      [2**ENG_IDX_W];

  logic                         host_abort_r;
  logic       [  NUM_RINGS-1:0] ptr_load_r;
  logic       [ RING_PTR_W-1:0] ptr_value_r;
  logic                         sync_wr_valid_r;
  logic       [  SYNC_ID_W-1:0] sync_wr_id_r;
  logic       [ SYNC_CNT_W-1:0] sync_wr_data_r;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  // The access takes effect in the first cycle of the access phase; PREADY
  // follows one cycle later with the registered read data and error.
  logic                         access;
  logic                         wr_access;
  logic       [ APB_DATA_W-1:0] byte_mask;
  logic       [ APB_DATA_W-1:0] read_data;
  logic                         read_hit;
  logic                         write_ok;
  logic                         write_err;

  assign access    = i_psel && i_penable && !pready_r;
  assign wr_access = access && i_pwrite;

  // The address is registered every cycle, so that the decode starts from a
  // flop. PADDR is the same in the setup and access phases, so the register
  // holds the access's address in every cycle of its access phase. It is not
  // reset, because the first cycle out of reset may carry a setup phase while
  // this unit is still in reset.
  logic [APB_ADDR_W-1:0] addr_r;

  always_ff @(posedge i_clk) begin
    addr_r <= i_paddr;
  end

  for (genvar b = 0; b < 4; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Decoded targets
  logic                  sel_ring;
  logic [    RING_W-1:0] ring_idx;
  logic [RING_OFS_W-1:0] ring_ofs;
  logic                  sel_err;
  logic [APB_ADDR_W-1:0] err_rel;
  logic [ ERR_IDX_W-1:0] err_idx;
  logic [ ERR_OFS_W-1:0] err_ofs;
  logic                  sel_sync;
  logic [ SYNC_ID_W-1:0] sync_idx;
  logic                  sel_cnt;
  logic [ ENG_IDX_W-1:0] cnt_idx;
  logic [ CNT_OFS_W-1:0] cnt_ofs;

  always_comb begin
    sel_ring = (addr_r[APB_ADDR_W-1:7] == A_RING_BASE[APB_ADDR_W-1:7]) &&
               (int'(addr_r[6:5]) < NUM_RINGS) && (addr_r[1:0] == 2'b00);
    ring_idx = RING_W'(addr_r[6:5]);
    ring_ofs = addr_r[4:0];
    err_rel = addr_r - A_ERR_BASE;
    sel_err  = (addr_r >= A_ERR_BASE) && (err_rel < APB_ADDR_W'(16 * ERR_DEPTH)) &&
               (err_rel[3:0] <= 4'h8) && (addr_r[1:0] == 2'b00);
    err_idx = err_rel[5:4];
    err_ofs = err_rel[3:0];
    sel_sync = (addr_r[APB_ADDR_W-1:6] == A_SYNC_BASE[APB_ADDR_W-1:6]) && (addr_r[1:0] == 2'b00);
    sync_idx = addr_r[5:2];
    sel_cnt  = (addr_r[APB_ADDR_W-1:8] == A_CNT_BASE[APB_ADDR_W-1:8]) &&
               (int'(addr_r[7:4]) < NUM_ENGINES) && (addr_r[1:0] == 2'b00);
    cnt_idx = addr_r[4+:ENG_IDX_W];
    cnt_ofs = addr_r[3:0];
  end

  // ==========================================================================
  // Read multiplexer and write legality
  // ==========================================================================
  // The position of a ring (base, size and fetch pointer) can be written only
  // while the ring is disabled and no job of it runs, because a running job
  // is still fetched from it. No job of a disabled ring starts.
  logic ring_idle;

  assign ring_idle = !ring_enable_r[ring_idx] && !i_ring_status[ring_idx].running;

  always_comb begin
    read_data = '0;
    read_hit  = 1'b0;
    write_ok  = 1'b0;

    unique case (1'b1)
      (addr_r == A_ID): begin
        read_data = ID_VALUE;
        read_hit  = 1'b1;
      end
      (addr_r == A_CONFIG): begin
        read_data[7:0]   = CFG_BLOCK_W'(BLOCK);
        read_data[11:8]  = CFG_CORES_W'(NUM_CORES);
        read_data[19:12] = CFG_BANKS_W'(NUM_BANKS);
        read_data[23:20] = CFG_RINGS_W'(NUM_RINGS);
        read_hit         = 1'b1;
      end
      (addr_r == A_CONTROL): begin
        read_hit = 1'b1;
        write_ok = 1'b1;
      end
      (addr_r == A_STATUS): begin
        read_data[0] = |i_engine_busy;
        read_data[1] = i_idle;
        read_data[3] = i_sync_out_empty;
        for (int r = 0; r < NUM_RINGS; r++) begin
          read_data[2] = read_data[2] | i_ring_status[r].running;
        end
        read_hit = 1'b1;
      end
      (addr_r == A_IRQ_STATUS): begin
        read_data[IRQ_W-1:0] = irq_status_r;
        read_hit             = 1'b1;
        write_ok             = 1'b1;
      end
      (addr_r == A_IRQ_ENABLE): begin
        read_data[IRQ_W-1:0] = irq_enable_r;
        read_hit             = 1'b1;
        write_ok             = 1'b1;
      end
      (addr_r == A_ERR_STATUS): begin
        read_data[2:0] = err_count_r;
        read_data[8]   = err_overflow_r;
        read_hit       = 1'b1;
        write_ok       = 1'b1;
      end
      sel_err: begin
        read_hit = 1'b1;
        unique case (err_ofs)
          4'h0: begin
            read_data[3:0]   = err_log_r[err_idx].cause;
            read_data[5:4]   = ERR_RING_W'(err_log_r[err_idx].ring);
            read_data[31:16] = err_log_r[err_idx].cmd_index;
          end
          4'h4: read_data = err_log_r[err_idx].addr[31:0];
          4'h8: begin
            read_data[7:0] = err_log_r[err_idx].addr[AXI_ADDR_W-1:32];
            read_data[9:8] = err_log_r[err_idx].resp;
            read_data[12+:AXI_ID_W] = err_log_r[err_idx].id;
          end
          default: read_hit = 1'b0;
        endcase
      end
      sel_ring: begin
        read_hit = 1'b1;
        unique case (ring_ofs)
          R_BASE_LO: begin
            read_data[31:6] = ring_base_r[ring_idx][31:6];
            write_ok        = ring_idle;
          end
          R_BASE_HI: begin
            read_data[7:0] = ring_base_r[ring_idx][AXI_ADDR_W-1:32];
            write_ok       = ring_idle;
          end
          R_SIZE: begin
            read_data[4:0] = ring_size_r[ring_idx];
            write_ok       = ring_idle && (i_pwdata[3:0] != 4'd0) && (i_pwdata[31:4] == '0);
          end
          R_TAIL: begin
            read_data[RING_PTR_W-1:0] = ring_tail_r[ring_idx];
            write_ok                  = 1'b1;
          end
          R_FETCH: begin
            read_data[RING_PTR_W-1:0] = i_ring_status[ring_idx].fetch_ptr;
            write_ok                  = ring_idle;
          end
          R_ENABLE: begin
            read_data[0] = ring_enable_r[ring_idx];
            write_ok     = (ring_size_r[ring_idx] != '0) || !i_pwdata[0];
          end
          R_JOBS:  read_data = i_ring_status[ring_idx].jobs_done;
          default: read_hit = 1'b0;
        endcase
      end
      sel_sync: begin
        read_data[SYNC_CNT_W-1:0] = i_sync_count[SYNC_CNT_W*sync_idx+:SYNC_CNT_W];
        read_hit                  = 1'b1;
        write_ok                  = 1'b1;
      end
      sel_cnt: begin
        read_hit = 1'b1;
        unique case (cnt_ofs)
          4'h0: read_data = busy_cnt_r[cnt_idx][31:0];
          4'h4: read_data[CNT_HI_W-1:0] = busy_hi_r[cnt_idx];
          4'h8: read_data = stall_cnt_r[cnt_idx][31:0];
          4'hc: read_data[CNT_HI_W-1:0] = stall_hi_r[cnt_idx];
          default: read_hit = 1'b0;
        endcase
      end
      default: begin
        read_hit = 1'b0;
      end
    endcase
  end

  assign write_err = !read_hit || !write_ok;

  // ==========================================================================
  // APB response
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r <= access;
      if (access) begin
        prdata_r  <= i_pwrite ? '0 : read_data;
        pslverr_r <= i_pwrite ? write_err : !read_hit;
      end else begin
        pslverr_r <= 1'b0;
      end
    end
  end

  assign o_pready  = pready_r;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  logic do_write;
  assign do_write = wr_access && !write_err;

  // ==========================================================================
  // Ring registers
  // ==========================================================================
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic hit;
    logic stopped_rise;

    assign hit          = do_write && sel_ring && (ring_idx == RING_W'(r));
    assign stopped_rise = i_ring_status[r].stopped && !ring_stopped_r[r];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_enable_r[r]  <= 1'b0;
        ring_base_r[r]    <= '0;
        ring_size_r[r]    <= '0;
        ring_tail_r[r]    <= '0;
        ring_stopped_r[r] <= 1'b0;
      end else begin
        ring_stopped_r[r] <= i_ring_status[r].stopped;
        if (hit && ring_ofs == R_BASE_LO) begin
          ring_base_r[r][31:0] <= merge(ring_base_r[r][31:0], i_pwdata, byte_mask) & 32'hffff_ffc0;
        end
        if (hit && ring_ofs == R_BASE_HI) begin
          ring_base_r[r][AXI_ADDR_W-1:32] <= i_pstrb[0] ? i_pwdata[7:0] :
                                             ring_base_r[r][AXI_ADDR_W-1:32];
        end
        if (hit && ring_ofs == R_SIZE && i_pstrb[0]) begin
          ring_size_r[r] <= {1'b0, i_pwdata[3:0]};
        end
        if (hit && ring_ofs == R_TAIL) begin
          ring_tail_r[r] <= RING_PTR_W'(merge(APB_DATA_W'(ring_tail_r[r]), i_pwdata, byte_mask));
        end
        // A stop reported by the command processor wins over a host write in
        // the same cycle, so the host always sees the ring disabled after it.
        if (stopped_rise) begin
          ring_enable_r[r] <= 1'b0;
        end else if (hit && ring_ofs == R_ENABLE && i_pstrb[0]) begin
          ring_enable_r[r] <= i_pwdata[0];
        end
      end
    end

    assign o_ring_cfg[r].enable    = ring_enable_r[r];
    assign o_ring_cfg[r].base      = ring_base_r[r];
    assign o_ring_cfg[r].size_log2 = ring_size_r[r];
    assign o_ring_cfg[r].tail      = ring_tail_r[r];
  end

  // ==========================================================================
  // Host commands
  // ==========================================================================
  // A write of a ring's position loads the fetch pointer, with the strobed
  // bytes of a fetch pointer write and unchanged otherwise, so that the
  // command processor drops what it fetched of the ring and fetches it again
  // from the new position.
  logic                  ring_move;
  logic [APB_DATA_W-1:0] fetch_mask;

  always_comb begin
    fetch_mask = '0;
    ring_move  = 1'b0;
    if (do_write && sel_ring) begin
      unique case (ring_ofs)
        R_BASE_LO: ring_move = i_pstrb != '0;
        R_BASE_HI: ring_move = i_pstrb[0];
        R_SIZE:    ring_move = i_pstrb[0];
        R_FETCH: begin
          fetch_mask = byte_mask;
          ring_move  = i_pstrb[1:0] != '0;
        end
        default: ring_move = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_abort_r    <= 1'b0;
      ptr_load_r      <= '0;
      ptr_value_r     <= '0;
      sync_wr_valid_r <= 1'b0;
      sync_wr_id_r    <= '0;
      sync_wr_data_r  <= '0;
    end else begin
      host_abort_r    <= do_write && (addr_r == A_CONTROL) && i_pstrb[0] && i_pwdata[0];
      sync_wr_valid_r <= do_write && sel_sync && i_pstrb[0];
      ptr_load_r      <= '0;
      if (ring_move) begin
        ptr_load_r[ring_idx] <= 1'b1;
        ptr_value_r          <= RING_PTR_W'(merge(APB_DATA_W'(i_ring_status[ring_idx].fetch_ptr),
                                                  i_pwdata, fetch_mask));
      end
      if (do_write && sel_sync) begin
        sync_wr_id_r   <= sync_idx;
        sync_wr_data_r <= i_pwdata[SYNC_CNT_W-1:0];
      end
    end
  end

  assign o_host_abort     = host_abort_r;
  assign o_ring_ptr_load  = ptr_load_r;
  assign o_ring_ptr_value = ptr_value_r;
  assign o_sync_wr_valid  = sync_wr_valid_r;
  assign o_sync_wr_id     = sync_wr_id_r;
  assign o_sync_wr_data   = sync_wr_data_r;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_nxt;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_ERR]          = i_err_valid;
    irq_set[IRQ_FENCE]        = i_fence_irq;
    irq_set[IRQ_W-1:IRQ_JOB0] = i_job_done;

    irq_clear                 = '0;
    if (do_write && addr_r == A_IRQ_STATUS) begin
      irq_clear = IRQ_W'(i_pwdata & byte_mask);
    end

    // A new event wins over a clear in the same cycle
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

    irq_enable_nxt = irq_enable_r;
    if (do_write && addr_r == A_IRQ_ENABLE) begin
      irq_enable_nxt = IRQ_W'(merge(APB_DATA_W'(irq_enable_r), i_pwdata, byte_mask));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // ==========================================================================
  // Error log
  // ==========================================================================
  logic err_clear;
  assign err_clear = do_write && (addr_r == A_ERR_STATUS) && i_pstrb[3] && i_pwdata[ERR_CLR_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_count_r    <= '0;
      err_overflow_r <= 1'b0;
    end else if (err_clear) begin
      err_count_r    <= '0;
      err_overflow_r <= 1'b0;
    end else if (i_err_valid) begin
      if (err_count_r == ERR_CNT_W'(ERR_DEPTH)) begin
        err_overflow_r <= 1'b1;
      end else begin
        err_count_r <= err_count_r + 1'b1;
      end
    end
  end

  // Entries are plain storage; the count says which are valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < ERR_DEPTH; n++) begin
        err_log_r[n] <= '0;
      end
    end else if (i_err_valid && !err_clear && err_count_r < ERR_CNT_W'(ERR_DEPTH)) begin
      err_log_r[err_count_r[ERR_IDX_W-1:0]] <= i_err_entry;
    end
  end

  // ==========================================================================
  // Activity counters
  // ==========================================================================
  // The activity inputs are registered first, so that the engines' status
  // logic and the 48-bit increment are timed in separate cycles. The high
  // half counts on the low half's all-ones term instead of its carry chain,
  // so that both halves are short increments side by side.
  function automatic logic [CNT_W-1:0] count_up(logic [CNT_W-1:0] count, logic step);
    logic low_full;
    low_full = &count[CNT_W/2-1:0];
    return {
      count[CNT_W-1:CNT_W/2] + (CNT_W - CNT_W / 2)'(step && low_full),
      count[CNT_W/2-1:0] + (CNT_W / 2)'(step)
    };
  endfunction

  logic [NUM_ENGINES-1:0] busy_q;
  logic [NUM_ENGINES-1:0] stall_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_q  <= '0;
      stall_q <= '0;
      for (int e = 0; e < 2 ** ENG_IDX_W; e++) begin
        busy_cnt_r[e]  <= '0;
        stall_cnt_r[e] <= '0;
      end
    end else begin
      busy_q  <= i_engine_busy;
      stall_q <= i_engine_stall;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        busy_cnt_r[e]  <= count_up(busy_cnt_r[e], busy_q[e]);
        stall_cnt_r[e] <= count_up(stall_cnt_r[e], stall_q[e]);
      end
    end
  end

  // A read of the low half keeps the high half of the same count, so that the
  // two reads of a 48-bit counter form one value.
  logic rd_cnt;
  assign rd_cnt = access && !i_pwrite && sel_cnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < 2 ** ENG_IDX_W; e++) begin
        busy_hi_r[e]  <= '0;
        stall_hi_r[e] <= '0;
      end
    end else if (rd_cnt) begin
      if (cnt_ofs == 4'h0) begin
        busy_hi_r[cnt_idx] <= busy_cnt_r[cnt_idx][CNT_W-1:32];
      end
      if (cnt_ofs == 4'h8) begin
        stall_hi_r[cnt_idx] <= stall_cnt_r[cnt_idx][CNT_W-1:32];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // APB: the access phase follows a setup phase and holds its controls
  property p_apb_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && i_penable && !o_pready) |=>
        (i_psel && i_penable && $stable(
        i_paddr
    ) && $stable(
        i_pwrite
    ));
  endproperty
  a_apb_stable :
  assert property (p_apb_stable);

  // The decode sees the address of the access phase
  a_addr_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable) |-> addr_r == i_paddr);

  // One wait state exactly
  a_pready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);
  a_pready_no_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready || !i_rst_n);

  // The error log never holds more than its depth
  a_err_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_count_r <= ERR_CNT_W'(ERR_DEPTH));

  // The interrupt follows status and enable
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));
`endif

endmodule
