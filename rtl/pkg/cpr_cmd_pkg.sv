// ============================================================================
// cpr_cmd_pkg.sv  Command encodings, issue and ring types
// ============================================================================
package cpr_cmd_pkg;

  // Each unit uses only part of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  import cpr_pkg::*;

  // ==========================================================================
  // Opcodes
  // ==========================================================================
  typedef enum logic [7:0] {
    OP_INVALID = 8'h00,
    OP_JOB     = 8'h01,
    OP_DMA     = 8'h02,
    OP_TMATMUL = 8'h03,
    OP_POST    = 8'h04,
    OP_REDUCE  = 8'h05,
    OP_TMU     = 8'h06,
    OP_SYNC    = 8'h07,
    OP_FENCE   = 8'h08
  } opcode_e;

  // Raw 64-byte command. Byte 0 is bits 7:0, dword d is bits 32d+31:32d.
  typedef logic [CMD_W-1:0] cmd_raw_t;

  // ==========================================================================
  // Field codes
  // ==========================================================================
  typedef enum logic [1:0] {
    INIT_ZERO   = 2'd0,
    INIT_CAUSAL = 2'd1,
    INIT_PSUM   = 2'd2
  } init_mode_e;

  typedef enum logic [2:0] {
    FUNC_NONE  = 3'd0,
    FUNC_EXP   = 3'd1,
    FUNC_RECIP = 3'd2,
    FUNC_RSQRT = 3'd3,
    FUNC_SILU  = 3'd4
  } func_e;

  // Bias and rescale operand source
  typedef enum logic [1:0] {
    VEC_OFF   = 2'd0,
    VEC_N     = 2'd1,
    VEC_M     = 2'd2,
    VEC_IMM   = 2'd3
  } vec_mode_e;

  typedef enum logic [1:0] {
    COMB_NONE = 2'd0,
    COMB_MUL  = 2'd1,
    COMB_ADD  = 2'd2
  } combine_e;

  typedef enum logic [1:0] {
    RED_MAX   = 2'd0,
    RED_SUM   = 2'd1,
    RED_SUMSQ = 2'd2
  } reduce_e;

  typedef enum logic [1:0] {
    TMU_COPY   = 2'd0,
    TMU_ZERO   = 2'd1,
    TMU_APPEND = 2'd2
  } tmu_kind_e;

  // ==========================================================================
  // Class layouts, most significant dword first
  // ==========================================================================
  typedef struct packed {
    logic [14*32-1:0] rsvd_hi;
    logic [15:0]      rsvd1;
    logic [15:0]      length;
    logic [22:0]      rsvd0;
    logic             irq;
    opcode_e          opcode;
  } cmd_job_t;

  typedef struct packed {
    logic [14*32-1:0] rsvd_hi;
    logic [31:0]      rsvd1;
    logic [22:0]      rsvd0;
    logic             irq;
    opcode_e          opcode;
  } cmd_fence_t;

  typedef struct packed {
    logic [13*32-1:0] rsvd_hi;
    logic [31:0]      rsvd2;
    logic [19:0]      rsvd1;
    logic [3:0]       peer;
    logic [3:0]       rsvd1b;
    logic [3:0]       sync_id;
    logic [22:0]      rsvd0;
    logic             wait_not_signal;
    opcode_e          opcode;
  } cmd_sync_t;

  typedef struct packed {
    logic [7*32-1:0]  rsvd_hi;
    logic [15:0]      gbuf_stride2;
    logic [15:0]      gbuf_stride1;
    logic [31:0]      sys_stride2;
    logic [31:0]      sys_stride1;
    logic [15:0]      count2;
    logic [15:0]      count1;
    logic [15:0]      rsvd4;
    logic [15:0]      row_bytes;
    logic [15:0]      rsvd3;
    logic [15:0]      gbuf_addr;
    logic [23:0]      rsvd2;
    logic [7:0]       sys_addr_hi;
    logic [31:0]      sys_addr_lo;
    logic [22:0]      rsvd0;
    logic             store;
    opcode_e          opcode;
  } cmd_dma_t;

  // One N segment of a TMATMUL
  typedef struct packed {
    logic [15:0]      rsvd_b;
    logic [15:0]      out_base;
    logic [15:0]      in1_base;
    logic             rsvd_a;
    logic             rotary;
    logic             in0_stationary;
    logic [12:0]      n;
  } mm_seg_t;

  // Post-process controls shared by TMATMUL and POST (dword 1 bits 31:24)
  typedef struct packed {
    logic             comb_fp8;
    combine_e         combine;
    vec_mode_e        scale_mode;
    logic             bias_negate;
    vec_mode_e        bias_mode;
  } pp_ctl_t;

  typedef struct packed {
    logic [15:0]      aux_b;
    logic [15:0]      aux_a;
    logic [31:0]      scale_arg;
    logic [31:0]      bias_arg;
    mm_seg_t [2:0]    seg;
    logic [15:0]      init_b;
    logic [15:0]      init_a;
    logic [15:0]      init_base;
    logic [15:0]      out_pitch_g;
    logic [15:0]      out_pitch_k;
    logic [15:0]      in1_pitch_g;
    logic [15:0]      in1_pitch_k;
    logic [15:0]      in0_pitch_g;
    logic [15:0]      in0_pitch_k;
    logic [15:0]      in0_base;
    pp_ctl_t          pp;
    logic [7:0]       k;
    func_e            func;
    logic [12:0]      m;
    logic [11:0]      rsvd0;
    logic             in1_fp;
    logic             in0_fp;
    logic             out_masked;
    out_fmt_e         out_fmt;
    op_fmt_e          in1_fmt;
    op_fmt_e          in0_fmt;
    init_mode_e       init;
    logic [1:0]       nseg_m1;
    logic             core;
    opcode_e          opcode;
  } cmd_mm_t;

  typedef struct packed {
    logic [15:0]      aux_b;
    logic [15:0]      aux_a;
    logic [31:0]      scale_arg;
    logic [31:0]      bias_arg;
    logic [8*32-1:0]  rsvd_mid;
    logic [15:0]      out_pitch_g;
    logic [15:0]      out_base;
    logic [15:0]      out_pitch_k;
    logic [15:0]      in_pitch_g;
    logic [15:0]      in_pitch_k;
    logic [15:0]      in_base;
    pp_ctl_t          pp;
    logic [7:0]       blocks;
    func_e            func;
    logic [12:0]      rows;
    logic [15:0]      rsvd0;
    logic             in_fp8;
    logic             out_masked;
    out_fmt_e         out_fmt;
    logic             in_masked;
    logic             in_fi32;
    logic             table_load;
    logic             core;
    opcode_e          opcode;
  } cmd_post_t;

  typedef struct packed {
    logic [12*32-1:0] rsvd_hi;
    logic [15:0]      out_base;
    logic [15:0]      in_pitch_g;
    logic [15:0]      in_pitch_k;
    logic [15:0]      in_base;
    logic [7:0]       rsvd1b;
    logic [7:0]       blocks;
    logic [2:0]       rsvd1a;
    logic [12:0]      rows;
    logic [15:0]      rsvd0b;
    logic             in_fp8;
    logic [1:0]       rsvd0;
    logic             in_masked;
    logic             in_fi32;
    reduce_e          kind;
    logic             core;
    opcode_e          opcode;
  } cmd_reduce_t;

  typedef struct packed {
    logic [10*32-1:0] rsvd_hi;
    logic [15:0]      dst_stride2;
    logic [15:0]      dst_stride1;
    logic [15:0]      src_stride2;
    logic [15:0]      src_stride1;
    logic [15:0]      count2;
    logic [15:0]      count1;
    logic [10:0]      rsvd2;
    logic [4:0]       dst_row;
    logic [15:0]      dst_base;
    logic [4:0]       rsvd1b;
    logic [5:0]       rows;
    logic [4:0]       src_row;
    logic [15:0]      src_base;
    logic [19:0]      rsvd0;
    logic             dst_fp8;
    logic             src_fp8;
    tmu_kind_e        kind;
    opcode_e          opcode;
  } cmd_tmu_t;

  // ==========================================================================
  // Issue to engines
  // ==========================================================================
  typedef struct packed {
    tag_t      tag;
    cmd_dma_t  cmd;
  } dma_issue_t;

  // A core takes TMATMUL, POST and REDUCE; the opcode selects the layout
  typedef struct packed {
    tag_t      tag;
    cmd_raw_t  cmd;
  } core_issue_t;

  typedef struct packed {
    tag_t      tag;
    cmd_tmu_t  cmd;
  } tmu_issue_t;

  // ==========================================================================
  // Rings
  // ==========================================================================
  typedef struct packed {
    logic                   enable;
    logic [AXI_ADDR_W-1:0]  base;
    logic [RING_SIZE_W-1:0] size_log2;
    logic [RING_PTR_W-1:0]  tail;
  } ring_cfg_t;

  typedef struct packed {
    logic [RING_PTR_W-1:0] fetch_ptr;
    logic [JOBS_W-1:0]     jobs_done;
    logic                  running;
    logic                  stopped;
  } ring_status_t;

  // Command fetch through the DMA read path
  typedef struct packed {
    logic                  valid;
    logic [AXI_ADDR_W-1:0] addr;
    logic [3:0]            cmds;
  } fetch_req_t;

  typedef struct packed {
    logic                  valid;
    logic                  last;
    logic [AXI_ID_W-1:0]   id;
    axi_resp_e             resp;
    word_t                 data;
  } fetch_rsp_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
