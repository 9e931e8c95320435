# ============================================================================
# plan_cases.mk  Top-level cases added for the test plan's cover points
# ============================================================================

# Sync counter overflow (error cause 7), logged without an abort
PLAN_CASES  := sync_overflow

TOP_CASES   += $(PLAN_CASES)
