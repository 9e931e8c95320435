/* ============================================================================
 * csr_header.c  Register header offsets exported to the testbench
 * ============================================================================
 */
#include "cpr_npu_regs.h"

enum {
  H_ID, H_ID_VALUE, H_CONFIG, H_CONTROL, H_STATUS, H_IRQ_STATUS, H_IRQ_ENABLE,
  H_IRQ_ERROR, H_IRQ_FENCE, H_IRQ_JOB_DONE, H_ERR_STATUS, H_ERR_CAUSE,
  H_ERR_ADDR_LO, H_ERR_ADDR_HI, H_RING_BASE_LO, H_RING_BASE_HI, H_RING_SIZE,
  H_RING_TAIL, H_RING_FETCH, H_RING_ENABLE, H_RING_JOBS, H_SYNC_COUNT,
  H_BUSY_LO, H_BUSY_HI, H_STALL_LO, H_STALL_HI, H_ERR_OVERFLOW, H_ERR_CLEAR,
  H_CONTROL_ABORT, H_STATUS_BUSY, H_STATUS_IDLE, H_STATUS_RUNNING,
  H_STATUS_SYNC_EMPTY, H_ENGINES, H_ENGINE_ARRAY, H_ENGINE_PPA
};

#ifdef __cplusplus
extern "C" unsigned cpr_hdr(int which, int index);
#endif

unsigned cpr_hdr(int which, int index) {
  switch (which) {
    case H_ID:            return CPR_ID;
    case H_ID_VALUE:      return CPR_ID_VALUE;
    case H_CONFIG:        return CPR_CONFIG;
    case H_CONTROL:       return CPR_CONTROL;
    case H_STATUS:        return CPR_STATUS;
    case H_IRQ_STATUS:    return CPR_IRQ_STATUS;
    case H_IRQ_ENABLE:    return CPR_IRQ_ENABLE;
    case H_IRQ_ERROR:     return CPR_IRQ_ERROR;
    case H_IRQ_FENCE:     return CPR_IRQ_FENCE;
    case H_IRQ_JOB_DONE:  return CPR_IRQ_JOB_DONE(index);
    case H_ERR_STATUS:    return CPR_ERR_STATUS;
    case H_ERR_CAUSE:     return CPR_ERR_CAUSE(index);
    case H_ERR_ADDR_LO:   return CPR_ERR_ADDR_LO(index);
    case H_ERR_ADDR_HI:   return CPR_ERR_ADDR_HI(index);
    case H_RING_BASE_LO:  return CPR_RING_BASE_LO(index);
    case H_RING_BASE_HI:  return CPR_RING_BASE_HI(index);
    case H_RING_SIZE:     return CPR_RING_SIZE(index);
    case H_RING_TAIL:     return CPR_RING_TAIL(index);
    case H_RING_FETCH:    return CPR_RING_FETCH(index);
    case H_RING_ENABLE:   return CPR_RING_ENABLE(index);
    case H_RING_JOBS:     return CPR_RING_JOBS(index);
    case H_SYNC_COUNT:    return CPR_SYNC_COUNT(index);
    case H_BUSY_LO:       return CPR_BUSY_LO(index);
    case H_BUSY_HI:       return CPR_BUSY_HI(index);
    case H_STALL_LO:      return CPR_STALL_LO(index);
    case H_STALL_HI:      return CPR_STALL_HI(index);
    case H_ERR_OVERFLOW:  return CPR_ERR_STATUS_OVERFLOW;
    case H_ERR_CLEAR:     return CPR_ERR_STATUS_CLEAR;
    case H_CONTROL_ABORT: return CPR_CONTROL_ABORT;
    case H_STATUS_BUSY:   return CPR_STATUS_BUSY;
    case H_STATUS_IDLE:   return CPR_STATUS_IDLE_ACK;
    case H_STATUS_RUNNING: return CPR_STATUS_JOB_RUNNING;
    case H_STATUS_SYNC_EMPTY: return CPR_STATUS_SYNC_OUT_EMPTY;
    case H_ENGINES:       return CPR_ENGINES(index);
    case H_ENGINE_ARRAY:  return CPR_ENGINE_ARRAY(index);
    case H_ENGINE_PPA:    return CPR_ENGINE_PPA(index);
    default:              return 0xffffffffu;
  }
}
