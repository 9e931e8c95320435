// ============================================================================
// cpr_pkg.sv  Build parameters, number formats and gbuf types
// ============================================================================
package cpr_pkg;

  // Each unit uses only part of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Build size
  // ==========================================================================
  // The reduced build (CPR_REDUCED) exists only so that place and route can
  // run one 8x8 core with two banks. The default values are the product.
`ifdef CPR_REDUCED
  localparam int unsigned BLOCK       = 8;
  localparam int unsigned NUM_CORES   = 1;
  localparam int unsigned NUM_BANKS   = 2;
`else
  localparam int unsigned BLOCK       = 32;
  localparam int unsigned NUM_CORES   = 2;
  localparam int unsigned NUM_BANKS   = 16;
`endif
  localparam int unsigned BANK_WORDS  = 1024;
  localparam int unsigned NUM_RINGS   = 2;
  localparam int unsigned AXI_ID_W    = 2;

  // ==========================================================================
  // Derived widths
  // ==========================================================================
  localparam int unsigned BLOCK_W     = $clog2(BLOCK);
  localparam int unsigned WORD_W      = 8 * BLOCK;
  localparam int unsigned WORD_BYTES  = WORD_W / 8;
  localparam int unsigned WORD_OFS_W  = $clog2(WORD_BYTES);
  localparam int unsigned GBUF_WORDS  = NUM_BANKS * BANK_WORDS;
  localparam int unsigned GADDR_W     = $clog2(GBUF_WORDS);
  localparam int unsigned BANK_W      = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned BANK_ROW_W  = $clog2(BANK_WORDS);
  localparam int unsigned RING_W      = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;
  localparam int unsigned CORE_W      = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;

  // System bus
  localparam int unsigned AXI_ADDR_W  = 40;
  localparam int unsigned AXI_DATA_W  = WORD_W;
  localparam int unsigned AXI_STRB_W  = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W   = 8;
  localparam int unsigned AXI_NUM_IDS = 2 ** AXI_ID_W;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_MAX_RD  = 16;
  localparam int unsigned AXI_MAX_WR  = 8;
  localparam int unsigned PAGE_BYTES  = 4096;
  localparam int unsigned AXI_SIZE_W  = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W  = 3;
  localparam int unsigned AXI_RESP_W  = 2;

  // Burst attributes: incrementing, normal non-cacheable bufferable, and
  // unprivileged secure data access
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR   = 2'b01;
  localparam logic [AXI_CACHE_W-1:0] AXI_CACHE_NC_BUF = 4'b0011;
  localparam logic [AXI_PROT_W-1:0]  AXI_PROT_DATA    = 3'b000;

  // Register bus
  localparam int unsigned APB_ADDR_W  = 12;
  localparam int unsigned APB_DATA_W  = 32;
  localparam int unsigned APB_STRB_W  = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W  = 3;

  // Command path
  localparam int unsigned CMD_BYTES   = 64;
  localparam int unsigned CMD_W       = 8 * CMD_BYTES;
  localparam int unsigned NUM_TAGS    = 16;
  localparam int unsigned TAG_W       = $clog2(NUM_TAGS);
  localparam int unsigned NUM_REGIONS = 32;
  localparam int unsigned REGION_WORDS = GBUF_WORDS / NUM_REGIONS;
  localparam int unsigned REGION_W    = $clog2(NUM_REGIONS);
  localparam int unsigned RING_PTR_W  = 16;
  localparam int unsigned RING_SIZE_W = 5;
  localparam int unsigned JOBS_W      = 32;
  localparam int unsigned JOB_LEN_W   = 16;
  localparam int unsigned DMA_QUEUE_DEPTH  = 4;
  localparam int unsigned CORE_QUEUE_DEPTH = 2;
  localparam int unsigned TMU_QUEUE_DEPTH  = 2;
  localparam int unsigned FETCH_MAX_CMDS   = 8;

  // Sync
  localparam int unsigned NUM_SYNC_IDS = 16;
  localparam int unsigned SYNC_ID_W   = $clog2(NUM_SYNC_IDS);
  localparam int unsigned SYNC_PEER_W = 4;
  localparam int unsigned SYNC_CNT_W  = 8;

  // Tensor geometry limits
  localparam int unsigned MAX_ROWS    = 4096;
  localparam int unsigned ROWS_W      = $clog2(MAX_ROWS) + 1;
  localparam int unsigned MAX_KBLOCKS = 128;
  localparam int unsigned KBLK_W      = $clog2(MAX_KBLOCKS) + 1;
  localparam int unsigned PITCH_W     = 16;

  // ==========================================================================
  // Number formats
  // ==========================================================================
  localparam int unsigned ELEM_W      = 8;
  localparam int unsigned ELEM4_W     = 4;
  localparam int unsigned EXP_W       = 8;
  localparam int unsigned FRAC_W      = 24;
  localparam int unsigned FI32_W      = EXP_W + FRAC_W;
  localparam int unsigned FI32_PER_WORD = WORD_W / FI32_W;
  localparam int unsigned FI32_ROW_WORDS = BLOCK / FI32_PER_WORD;
  // Exact block dot product: BLOCK products of two 8-bit elements
  localparam int unsigned DOT_W       = 2 * ELEM_W + BLOCK_W;
  localparam int unsigned DOT_EXP_W   = EXP_W + 2;

  typedef logic signed [ELEM_W-1:0]  elem_t;
  typedef logic signed [ELEM4_W-1:0] elem4_t;
  typedef logic signed [EXP_W-1:0]   bexp_t;
  typedef logic signed [DOT_W-1:0]   dot_t;
  typedef logic signed [DOT_EXP_W-1:0] dot_exp_t;

  // FI32: value = frac x 2^exp, exp in bits 31:24, frac in bits 23:0
  typedef struct packed {
    logic signed [EXP_W-1:0]  exp;
    logic signed [FRAC_W-1:0] frac;
  } fi32_t;

  localparam fi32_t FI32_ZERO    = '{exp: 8'sh00, frac: 24'sh000000};
  localparam fi32_t FI32_MASK    = '{exp: 8'sh7f, frac: 24'sh800000};
  localparam fi32_t FI32_MAX_POS = '{exp: 8'sh7f, frac: 24'sh7fffff};
  localparam fi32_t FI32_MAX_NEG = '{exp: 8'sh7f, frac: 24'sh800001};
  localparam logic signed [EXP_W-1:0] FI32_EXP_MIN = -8'sd128;
  localparam logic signed [EXP_W-1:0] FI32_EXP_MAX = 8'sd127;
  // Exponent byte of an all-zero or fully masked MXINT8 block
  localparam logic signed [EXP_W-1:0] BLOCK_EXP_EMPTY = -8'sd128;

  typedef enum logic {
    FMT_MXINT8 = 1'b0,
    FMT_MXINT4 = 1'b1
  } op_fmt_e;

  typedef enum logic [1:0] {
    OUT_MXINT8 = 2'd0,
    OUT_FI32   = 2'd1,
    OUT_NONE   = 2'd2,
    OUT_MXFP8  = 2'd3
  } out_fmt_e;

  // ==========================================================================
  // Floating-point elements
  // ==========================================================================
  // A block enters the array as integers n with an adjustment A of its
  // stored exponent X. The operand exponent X + A takes one bit more than X.
  localparam int unsigned OP_EXP_W      = EXP_W + 1;
  localparam int unsigned EXP_ADJ_W     = 5;
  localparam int unsigned E4M3_BINADE_W = 5;
  localparam int unsigned E4M3_MANT_W   = 4;

  typedef logic signed [OP_EXP_W-1:0]  op_exp_t;
  typedef logic signed [EXP_ADJ_W-1:0] exp_adj_t;
  // Binade plus 9, from 0 for 2^-9 to 17 for 448
  typedef logic [E4M3_BINADE_W-1:0]    e4m3_binade_t;

  localparam logic [ELEM_W-1:0] E4M3_MASK   = 8'hff;
  localparam exp_adj_t          E2M1_ADJUST = -5'sd1;
  // A from the binade plus 9 of the largest element: kmax - 6
  localparam exp_adj_t          E4M3_ADJUST_OFFSET = 5'sd15;

  // E4M3 element with its significand scaled to 8 to 15
  typedef struct packed {
    logic                         negative;
    logic                         zero;
    e4m3_binade_t                 binade;
    logic [E4M3_MANT_W-1:0]       mant;
  } e4m3_t;

  // ==========================================================================
  // Global buffer
  // ==========================================================================
  typedef logic [GADDR_W-1:0] gaddr_t;
  typedef logic [WORD_W-1:0]  word_t;

  // Read port numbering
  localparam int unsigned GB_RD_DMA   = 0;
  localparam int unsigned GB_RD_TMU   = 1;
  localparam int unsigned GB_RD_CORE0 = 2;
  localparam int unsigned GB_RD_PER_CORE = 3;
  localparam int unsigned GB_RD_PORTS = GB_RD_CORE0 + GB_RD_PER_CORE * NUM_CORES;

  // A core's read ports hold its operand ports first, then its PPA port
  localparam int unsigned GB_RD_OPA_PORTS = 2;
  localparam int unsigned GB_RD_PPA_OFS   = GB_RD_OPA_PORTS;

  // Write port numbering
  localparam int unsigned GB_WR_DMA   = 0;
  localparam int unsigned GB_WR_TMU   = 1;
  localparam int unsigned GB_WR_CORE0 = 2;
  localparam int unsigned GB_WR_PORTS = GB_WR_CORE0 + NUM_CORES;

  // Fixed latency from bank grant to read data at the port
  localparam int unsigned GB_RD_LATENCY = 3;

  typedef struct packed {
    logic   valid;
    gaddr_t addr;
  } gb_rd_req_t;

  typedef struct packed {
    logic   valid;
    word_t  data;
  } gb_rd_rsp_t;

  typedef struct packed {
    logic   valid;
    gaddr_t addr;
    word_t  data;
  } gb_wr_req_t;

  // The bank and row functions each read only part of the address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] gb_bank(gaddr_t addr);
    if (NUM_BANKS == 1) begin
      return '0;
    end
    return addr[BANK_W-1:0] ^ addr[2*BANK_W-1:BANK_W];
  endfunction

  function automatic logic [BANK_ROW_W-1:0] gb_row(gaddr_t addr);
    return addr[GADDR_W-1-:BANK_ROW_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Tags, regions and engine events
  // ==========================================================================
  typedef logic [TAG_W-1:0]       tag_t;
  typedef logic [NUM_REGIONS:0]   region_set_t;
  localparam int unsigned REGION_TABLE = NUM_REGIONS;

  typedef struct packed {
    logic valid;
    tag_t tag;
  } tag_event_t;

  // ==========================================================================
  // Errors
  // ==========================================================================
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_AXI_DATA    = 4'd1,
    ERR_AXI_FETCH   = 4'd2,
    ERR_MALFORMED   = 4'd3,
    ERR_UNSUPPORTED = 4'd4,
    ERR_FRAMING     = 4'd5,
    ERR_HOST_ABORT  = 4'd6,
    ERR_SYNC_OVF    = 4'd7
  } err_cause_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // Error report from an engine, tied to the command's tag
  typedef struct packed {
    logic                  valid;
    tag_t                  tag;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    axi_resp_e             resp;
  } axi_err_t;

  // Error-log entry as written by cpr_cmd
  typedef struct packed {
    err_cause_e            cause;
    logic [RING_W-1:0]     ring;
    logic [RING_PTR_W-1:0] cmd_index;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    axi_resp_e             resp;
  } err_entry_t;

  // ==========================================================================
  // Floating-point element decode
  // ==========================================================================
  // 0x7F reads as 0x7E and 0x80 as zero. The caller handles the mask code.
  function automatic e4m3_t e4m3_decode(logic [ELEM_W-1:0] code);
    e4m3_t   d;
    logic [3:0] field_e;
    logic [2:0] field_f;
    field_e    = code[6:3];
    field_f    = code[2:0];
    d.negative = code[7];
    d.zero     = (code[6:0] == '0);
    if (field_e == 4'd15 && field_f == 3'd7) begin
      field_f = 3'd6;
    end
    if (field_e != '0) begin
      d.binade = e4m3_binade_t'(field_e) + e4m3_binade_t'(2);
      d.mant   = {1'b1, field_f};
    end else if (field_f[2]) begin
      d.binade = e4m3_binade_t'(2);
      d.mant   = {field_f, 1'b0};
    end else if (field_f[1]) begin
      d.binade = e4m3_binade_t'(1);
      d.mant   = {field_f[1:0], 2'b00};
    end else begin
      d.binade = '0;
      d.mant   = {field_f[0], 3'b000};
    end
    return d;
  endfunction

  // Twice an E2M1 element, from -12 to 12
  function automatic elem_t e2m1_units(logic [ELEM4_W-1:0] code);
    logic [ELEM_W-1:0] mag;
    case (code[2:0])
      3'd0:    mag = 8'd0;
      3'd1:    mag = 8'd1;
      3'd2:    mag = 8'd2;
      3'd3:    mag = 8'd3;
      3'd4:    mag = 8'd4;
      3'd5:    mag = 8'd6;
      3'd6:    mag = 8'd8;
      default: mag = 8'd12;
    endcase
    return code[3] ? -elem_t'(mag) : elem_t'(mag);
  endfunction

  // FI32 rounding of an E4M3 element times 2^x, exact for x of -119 or
  // more. The caller applies the mask code of a masked input.
  localparam int unsigned E4M3_DROP_W = $clog2(FRAC_W + 1);
  typedef logic signed [EXP_W+1:0] e4m3_fi32_exp_t;

  function automatic fi32_t e4m3_to_fi32(logic [ELEM_W-1:0] code, bexp_t x);
    e4m3_t                  d;
    e4m3_fi32_exp_t         e;
    logic [E4M3_DROP_W-1:0] drop;
    logic [FRAC_W:0]        ext;
    logic [FRAC_W-1:0]      mag;
    logic                   guard;
    logic                   sticky;
    fi32_t                  r;
    d   = e4m3_decode(code);
    // Significand 8 to 15 placed at bits 22:19
    e   = e4m3_fi32_exp_t'(x) + e4m3_fi32_exp_t'(d.binade) - e4m3_fi32_exp_t'(31);
    mag = FRAC_W'(d.mant) << (FRAC_W - 1 - E4M3_MANT_W);

    // Below the smallest exponent the significand is shifted out and
    // rounded once
    if (e < e4m3_fi32_exp_t'(FI32_EXP_MIN)) begin
      drop   = (e < e4m3_fi32_exp_t'(FI32_EXP_MIN) - e4m3_fi32_exp_t'(FRAC_W)) ?
               E4M3_DROP_W'(FRAC_W) : E4M3_DROP_W'(e4m3_fi32_exp_t'(FI32_EXP_MIN) - e);
      ext    = {mag, 1'b0} >> drop;
      guard  = ext[0];
      sticky = ({mag, 1'b0} & (((FRAC_W + 1)'(1) << drop) - (FRAC_W + 1)'(1))) != '0;
      mag    = ext[FRAC_W:1] + FRAC_W'(guard && (sticky || ext[1]));
      e      = e4m3_fi32_exp_t'(FI32_EXP_MIN);
    end else if (d.negative && d.mant == 4'd8 && e > e4m3_fi32_exp_t'(FI32_EXP_MIN)) begin
      // -2^22 is written as -2^23 one exponent lower
      mag = mag << 1;
      e   = e - e4m3_fi32_exp_t'(1);
    end
    if (d.zero || mag == '0) begin
      r = FI32_ZERO;
    end else begin
      r.exp  = bexp_t'(e);
      r.frac = d.negative ? -$signed(mag) : $signed(mag);
    end
    return r;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
