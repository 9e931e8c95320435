# ============================================================================
# plan_cases.mk  Top-level cases added for the test plan's cover points
# ============================================================================

# Sync counter overflow (error cause 7), logged without an abort, and jobs
# that run across the end of their ring and the 16-bit pointer wrap
PLAN_CASES  := sync_overflow ring_wrap
PLAN_MODES  := ring_wrap--backpressure

TOP_CASES   += $(PLAN_CASES)
TOP_MODES   += $(PLAN_MODES)
