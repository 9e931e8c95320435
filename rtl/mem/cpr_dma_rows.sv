// ============================================================================
// cpr_dma_rows.sv  Row walker for strided DMA commands
// ============================================================================
module cpr_dma_rows
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_dma_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,

  // Commands
  input  logic        i_issue_valid,
  input  dma_issue_t  i_issue,
  output logic        o_issue_ready,

  // Command slot
  input  logic        i_slot_free,
  input  cslot_t      i_slot,
  output logic        o_start,

  // Rows with geometry
  output logic        o_row_valid,
  output dma_row_t    o_row,
  input  logic        i_row_ready,

  input  logic        i_abort,
  output logic        o_active
);

  // Split of the system address between its two adds
  localparam int unsigned SYS_LO_W = 20;
  localparam int unsigned SYS_HI_W = AXI_ADDR_W - SYS_LO_W;

  typedef logic [SYS_LO_W-1:0] sys_lo_t;
  typedef logic [SYS_HI_W-1:0] sys_hi_t;

  // Row length, row counts and system strides as the command holds them
  localparam int unsigned ROW_BYTES_W = $bits(i_issue.cmd.row_bytes);
  localparam int unsigned COUNT_W = $bits(i_issue.cmd.count1);
  localparam int unsigned SYS_STRIDE_W = $bits(i_issue.cmd.sys_stride1);

  typedef logic [ROW_BYTES_W-1:0] row_bytes_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SYS_STRIDE_W-1:0] sys_stride_t;

  // ==========================================================================
  // Command state
  // ==========================================================================
  logic                  active_r;
  logic                  store_r;
  cslot_t                cslot_r;
  tag_t                  tag_r;
  row_bytes_t            bytes_r;
  count_t                count1_r;
  count_t                inner_r;
  count_t                outer_r;
  sys_stride_t           sys_stride1_r;
  sys_stride_t           sys_stride2_r;
  gaddr_t                gbuf_stride1_r;
  gaddr_t                gbuf_stride2_r;
  sys_lo_t               row_lo_r;
  sys_hi_t               row_hi_r;
  logic                  row_carry_r;
  sys_lo_t               base_lo_r;
  sys_hi_t               base_hi_r;
  logic                  base_carry_r;
  gaddr_t                row_gaddr_r;
  gaddr_t                base_gaddr_r;

  logic                  take;
  logic                  emit;
  logic                  last_row;
  logic                  stage_ready;
  logic [SYS_LO_W:0]     next_lo;
  sys_hi_t               next_hi;
  logic [SYS_LO_W:0]     next_base_lo;
  sys_hi_t               next_base_hi;
  logic [AXI_ADDR_W-1:0] row_sys;
  gaddr_t                next_gaddr;
  gaddr_t                next_base_gaddr;

  // Geometry stage
  logic                  geo_valid_r;
  dma_row_t              geo_r;
  dma_row_t              geo_nxt;

  assign last_row      = (inner_r == '0) && (outer_r == '0);
  assign stage_ready   = !geo_valid_r || i_row_ready;
  assign emit          = active_r && stage_ready;
  assign o_issue_ready = i_rst_n && i_slot_free && !i_abort &&
                         (!active_r || (emit && last_row));
  assign take          = i_issue_valid && o_issue_ready;
  assign o_start       = take;
  assign o_active      = active_r;

  // ==========================================================================
  // Row addresses
  // ==========================================================================
  // Both candidates are summed in parallel so that one add sits in the path.
  // The 40-bit system address is held as two halves and the carry out of the
  // last low add, which reaches the high half one row later. The address of
  // the current row is the high half plus that carry, beside the low half.
  assign next_base_lo    = {1'b0, base_lo_r} + {1'b0, sys_stride2_r[SYS_LO_W-1:0]};
  assign next_base_hi    = base_hi_r + sys_hi_t'(sys_stride2_r[SYS_STRIDE_W-1:SYS_LO_W]) +
                           sys_hi_t'(base_carry_r);
  assign next_base_gaddr = base_gaddr_r + gbuf_stride2_r;
  assign next_lo    = (inner_r == '0) ? next_base_lo :
                      {1'b0, row_lo_r} + {1'b0, sys_stride1_r[SYS_LO_W-1:0]};
  assign next_hi    = (inner_r == '0) ? next_base_hi :
                      row_hi_r + sys_hi_t'(sys_stride1_r[SYS_STRIDE_W-1:SYS_LO_W]) + sys_hi_t'(row_carry_r);
  assign next_gaddr = (inner_r == '0) ? next_base_gaddr : row_gaddr_r + gbuf_stride1_r;
  assign row_sys    = {row_hi_r + sys_hi_t'(row_carry_r), row_lo_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (take) begin
      active_r <= 1'b1;
    end else if (emit && (last_row || i_abort)) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      store_r        <= i_issue.cmd.store;
      cslot_r        <= i_slot;
      tag_r          <= i_issue.tag;
      bytes_r        <= i_issue.cmd.row_bytes;
      count1_r       <= i_issue.cmd.count1 - count_t'(1);
      inner_r        <= i_issue.cmd.count1 - count_t'(1);
      outer_r        <= i_issue.cmd.count2 - count_t'(1);
      sys_stride1_r  <= i_issue.cmd.sys_stride1;
      sys_stride2_r  <= i_issue.cmd.sys_stride2;
      gbuf_stride1_r <= gaddr_t'(i_issue.cmd.gbuf_stride1);
      gbuf_stride2_r <= gaddr_t'(i_issue.cmd.gbuf_stride2);
      {row_hi_r, row_lo_r}   <= {i_issue.cmd.sys_addr_hi, i_issue.cmd.sys_addr_lo};
      {base_hi_r, base_lo_r} <= {i_issue.cmd.sys_addr_hi, i_issue.cmd.sys_addr_lo};
      row_carry_r    <= 1'b0;
      base_carry_r   <= 1'b0;
      row_gaddr_r    <= gaddr_t'(i_issue.cmd.gbuf_addr);
      base_gaddr_r   <= gaddr_t'(i_issue.cmd.gbuf_addr);
    end else if (emit) begin
      row_lo_r    <= next_lo[SYS_LO_W-1:0];
      row_carry_r <= next_lo[SYS_LO_W];
      row_hi_r    <= next_hi;
      row_gaddr_r <= next_gaddr;
      if (inner_r == '0) begin
        inner_r      <= count1_r;
        outer_r      <= outer_r - count_t'(1);
        base_lo_r    <= next_base_lo[SYS_LO_W-1:0];
        base_carry_r <= next_base_lo[SYS_LO_W];
        base_hi_r    <= next_base_hi;
        base_gaddr_r <= next_base_gaddr;
      end else begin
        inner_r <= inner_r - count_t'(1);
      end
    end
  end

  // ==========================================================================
  // Beat geometry
  // ==========================================================================
  // A row needs one beat more than words when its last byte falls past the
  // end of the beat that holds the row's last word lane.
  logic [WORD_OFS_W:0] last_lane;
  // Only the lane of the row end is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_OFS_W:0] end_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  row_bytes_t          bytes_m1;

  always_comb begin
    bytes_m1  = bytes_r - row_bytes_t'(1);
    last_lane = {1'b0, row_sys[WORD_OFS_W-1:0]} + {1'b0, bytes_m1[WORD_OFS_W-1:0]};
    end_lane  = {1'b0, row_sys[WORD_OFS_W-1:0]} + {1'b0, bytes_r[WORD_OFS_W-1:0]};

    geo_nxt            = '0;
    geo_nxt.beat       = row_sys[AXI_ADDR_W-1:WORD_OFS_W];
    geo_nxt.ofs        = row_sys[WORD_OFS_W-1:0];
    geo_nxt.tail       = bytes_r[WORD_OFS_W-1:0];
    geo_nxt.end_ofs    = end_lane[WORD_OFS_W-1:0];
    geo_nxt.extra_beat = last_lane[WORD_OFS_W];
    geo_nxt.extra_word = (row_sys[WORD_OFS_W-1:0] != '0) && !last_lane[WORD_OFS_W];
    geo_nxt.beats      = beats_t'(bytes_m1[ROW_BYTES_W-1:WORD_OFS_W]) +
                         (last_lane[WORD_OFS_W] ? beats_t'(2) : beats_t'(1));
    geo_nxt.gaddr      = row_gaddr_r;
    geo_nxt.store      = store_r;
    geo_nxt.cslot      = cslot_r;
    geo_nxt.tag        = tag_r;
    geo_nxt.last       = last_row || i_abort;
    geo_nxt.drop       = i_abort;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geo_valid_r <= 1'b0;
    end else if (stage_ready) begin
      geo_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      geo_r <= geo_nxt;
    end
  end

  assign o_row_valid = geo_valid_r;
  assign o_row       = geo_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The formatter puts each operand of a sampled-value function on its own
  // line, so the properties keep their hand layout.
  // verilog_format: off
  a_issue_fields : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> i_issue.cmd.row_bytes != '0 && i_issue.cmd.count1 != '0 &&
             i_issue.cmd.count2 != '0);

  a_row_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_valid && !i_row_ready |=> o_row_valid && $stable(o_row));

  a_no_take_in_abort : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |-> !take);

  a_beats_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_valid |-> o_row.beats != '0);
  // verilog_format: on

endmodule
