// ============================================================================
// cpr_dma_pkg.sv  Internal types of the DMA engine
// ============================================================================
package cpr_dma_pkg;

  import cpr_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // A row of 65535 bytes at the worst alignment spans 65534/WORD_BYTES + 2
  // beats at most, under 2^(17 - WORD_OFS_W).
  localparam int unsigned BEATS_W = 17 - WORD_OFS_W;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - WORD_OFS_W;
  localparam int unsigned LEN_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned NUM_CSLOTS = 8;
  localparam int unsigned CSLOT_W = $clog2(NUM_CSLOTS);
  localparam int unsigned RD_SLOT_W = $clog2(AXI_MAX_RD);
  localparam int unsigned WR_SLOT_W = $clog2(AXI_MAX_WR);
  localparam int unsigned FETCH_BEATS_W = $clog2(FETCH_MAX_CMDS * CMD_BYTES / WORD_BYTES + 1);

  // Row queue ahead of the split, and gbuf words the read path hands on in
  // a cycle
  localparam int unsigned ROW_QUEUE_DEPTH = 2;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_QUEUE_DEPTH + 1);
  localparam int unsigned RD_WORDS = 2;
  localparam int unsigned RD_WORDS_W = $clog2(RD_WORDS + 1);

  // gbuf write queue, and writes granted but not yet done
  localparam int unsigned WQ_DEPTH = 16;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned WR_FLIGHT = 8;

  // Store data returned from the gbuf and not yet sent on W. A read holds
  // its place for six cycles (gbuf queue, three cycles of read latency,
  // return buffer, reservation count), so six places keep one read a cycle.
  localparam int unsigned SQ_DEPTH = 6;

  // Realignment shifts in two steps, low offset bits last
  localparam int unsigned FINE_BITS = (WORD_OFS_W + 1) / 2;

  localparam int unsigned PAGE_BEATS = PAGE_BYTES / WORD_BYTES;
  localparam int unsigned PAGE_OFS_W = $clog2(PAGE_BEATS);

  typedef logic [CSLOT_W-1:0] cslot_t;
  typedef logic [WORD_OFS_W-1:0] ofs_t;
  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;
  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;

  // ==========================================================================
  // Burst checks
  // ==========================================================================
  function automatic logic in_page(logic [PAGE_OFS_W-1:0] beat, logic [AXI_LEN_W-1:0] len);
    return ({1'b0, beat} + (PAGE_OFS_W + 1)'(len)) < (PAGE_OFS_W + 1)'(PAGE_BEATS);
  endfunction

  function automatic logic in_block(logic [LEN_W-1:0] beat, logic [AXI_LEN_W-1:0] len);
    return ({4'b0, beat} + (LEN_W + 4)'(len)) < (LEN_W + 4)'(AXI_MAX_BEATS);
  endfunction

  // ==========================================================================
  // Row with its beat geometry
  // ==========================================================================
  typedef struct packed {
    beat_addr_t beat;
    ofs_t       ofs;
    ofs_t       tail;
    ofs_t       end_ofs;
    beats_t     beats;
    logic       extra_beat;
    logic       extra_word;
    gaddr_t     gaddr;
    logic       store;
    cslot_t     cslot;
    tag_t       tag;
    logic       last;
    logic       drop;
  } dma_row_t;

  // ==========================================================================
  // Burst
  // ==========================================================================
  // gaddr is the gbuf word of the first beat of the burst. nread counts the
  // gbuf words a store burst consumes.
  typedef struct packed {
    beat_addr_t beat;
    len_t       len;
    axi_id_t    id;
    logic       first;
    logic       last;
    logic       last_cmd;
    logic       store;
    cslot_t     cslot;
    tag_t       tag;
    gaddr_t     gaddr;
    ofs_t       ofs;
    ofs_t       tail;
    ofs_t       end_ofs;
    logic       extra_word;
    logic [LEN_W:0] nread;
  } dma_burst_t;

  typedef struct packed {
    beat_addr_t beat;
    len_t       len;
    axi_id_t    id;
    logic       last;
  } dma_fetch_burst_t;

  // Read burst in flight
  typedef struct packed {
    logic       fetch;
    logic       fetch_last;
    beat_addr_t beat;
    logic       first;
    logic       last;
    cslot_t     cslot;
    tag_t       tag;
    gaddr_t     gaddr;
    ofs_t       ofs;
    ofs_t       tail;
    logic       extra_word;
  } dma_rd_desc_t;

  // Write burst in flight
  typedef struct packed {
    beat_addr_t beat;
    cslot_t     cslot;
    tag_t       tag;
  } dma_wr_desc_t;

  // Word for the gbuf write port
  typedef struct packed {
    cslot_t cslot;
    gaddr_t addr;
    word_t  data;
  } dma_gb_word_t;

  typedef struct packed {
    tag_t      tag;
    axi_id_t   id;
    logic [AXI_ADDR_W-1:0] addr;
    axi_resp_e resp;
  } dma_err_t;

endpackage
