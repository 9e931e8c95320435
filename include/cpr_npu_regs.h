/* ============================================================================
 * cpr_npu_regs.h  Cupar-NPU register map for software
 * ============================================================================
 */
#ifndef CPR_NPU_REGS_H
#define CPR_NPU_REGS_H

/* ----------------------------------------------------------------------------
 * Identification and control
 * ------------------------------------------------------------------------- */
#define CPR_ID                  0x000u
#define CPR_ID_VALUE            0x43505231u
#define CPR_CONFIG              0x004u
#define CPR_CONFIG_BLOCK_SHIFT      0u
#define CPR_CONFIG_BLOCK_MASK       0x000000ffu
#define CPR_CONFIG_CORES_SHIFT      8u
#define CPR_CONFIG_CORES_MASK       0x00000f00u
#define CPR_CONFIG_BANKS_SHIFT      12u
#define CPR_CONFIG_BANKS_MASK       0x000ff000u
#define CPR_CONFIG_RINGS_SHIFT      20u
#define CPR_CONFIG_RINGS_MASK       0x00f00000u
#define CPR_CONTROL             0x008u
#define CPR_CONTROL_ABORT           0x00000001u
#define CPR_STATUS              0x00cu
#define CPR_STATUS_BUSY             0x00000001u
#define CPR_STATUS_IDLE_ACK         0x00000002u
#define CPR_STATUS_JOB_RUNNING      0x00000004u
#define CPR_STATUS_SYNC_OUT_EMPTY   0x00000008u

/* ----------------------------------------------------------------------------
 * Interrupts
 * ------------------------------------------------------------------------- */
#define CPR_IRQ_STATUS          0x010u
#define CPR_IRQ_ENABLE          0x014u
#define CPR_IRQ_ERROR               0x00000001u
#define CPR_IRQ_FENCE               0x00000002u
#define CPR_IRQ_JOB_DONE(r)         (0x00000004u << (r))

/* ----------------------------------------------------------------------------
 * Error log
 * ------------------------------------------------------------------------- */
#define CPR_ERR_STATUS          0x020u
#define CPR_ERR_STATUS_COUNT_MASK   0x00000007u
#define CPR_ERR_STATUS_OVERFLOW     0x00000100u
#define CPR_ERR_STATUS_CLEAR        0x80000000u
#define CPR_ERR_ENTRIES         4u
#define CPR_ERR_CAUSE(n)        (0x030u + 0x10u * (n))
#define CPR_ERR_ADDR_LO(n)      (0x034u + 0x10u * (n))
#define CPR_ERR_ADDR_HI(n)      (0x038u + 0x10u * (n))
#define CPR_ERR_CAUSE_CODE_MASK     0x0000000fu
#define CPR_ERR_CAUSE_RING_SHIFT    4u
#define CPR_ERR_CAUSE_RING_MASK     0x00000030u
#define CPR_ERR_CAUSE_INDEX_SHIFT   16u
#define CPR_ERR_ADDR_HI_MASK        0x000000ffu
#define CPR_ERR_RESP_SHIFT          8u
#define CPR_ERR_RESP_MASK           0x00000300u
#define CPR_ERR_ID_SHIFT            12u
#define CPR_ERR_ID_MASK             0x00003000u

#define CPR_CAUSE_AXI_DATA      1u
#define CPR_CAUSE_AXI_FETCH     2u
#define CPR_CAUSE_MALFORMED     3u
#define CPR_CAUSE_UNSUPPORTED   4u
#define CPR_CAUSE_FRAMING       5u
#define CPR_CAUSE_HOST_ABORT    6u
#define CPR_CAUSE_SYNC_OVERFLOW 7u

/* ----------------------------------------------------------------------------
 * Rings
 * ------------------------------------------------------------------------- */
#define CPR_RING_BASE_LO(r)     (0x100u + 0x20u * (r))
#define CPR_RING_BASE_HI(r)     (0x104u + 0x20u * (r))
#define CPR_RING_SIZE(r)        (0x108u + 0x20u * (r))
#define CPR_RING_TAIL(r)        (0x10cu + 0x20u * (r))
#define CPR_RING_FETCH(r)       (0x110u + 0x20u * (r))
#define CPR_RING_ENABLE(r)      (0x114u + 0x20u * (r))
#define CPR_RING_JOBS(r)        (0x118u + 0x20u * (r))

/* ----------------------------------------------------------------------------
 * Sync counters
 * ------------------------------------------------------------------------- */
#define CPR_SYNC_IDS            16u
#define CPR_SYNC_COUNT(i)       (0x200u + 0x4u * (i))
#define CPR_SYNC_COUNT_MASK     0x000000ffu

/* ----------------------------------------------------------------------------
 * Activity counters
 * ------------------------------------------------------------------------- */
#define CPR_ENGINE_CMD          0u
#define CPR_ENGINE_DMA          1u
#define CPR_ENGINE_TMU          2u
#define CPR_ENGINE_TABLE        3u
#define CPR_ENGINE_REDUCE       4u
#define CPR_ENGINE_ARRAY(c)     (5u + 2u * (c))
#define CPR_ENGINE_PPA(c)       (6u + 2u * (c))
#define CPR_ENGINES(cores)      (5u + 2u * (cores))
#define CPR_BUSY_LO(e)          (0x300u + 0x10u * (e))
#define CPR_BUSY_HI(e)          (0x304u + 0x10u * (e))
#define CPR_STALL_LO(e)         (0x308u + 0x10u * (e))
#define CPR_STALL_HI(e)         (0x30cu + 0x10u * (e))

#endif /* CPR_NPU_REGS_H */
