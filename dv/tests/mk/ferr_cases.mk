# ============================================================================
# ferr_cases.mk  Fetch errors met by a ring enabled again
# ============================================================================

# A second fetch error of a job fetched ahead, and a ring enabled again
# while its running job is aborted for a fetch error (interface
# specification, sections 6.1 and 7). Written by dv/model/gen_ferr_cases.py,
# in both builds, and run in normal mode only, because the host steps wait
# for each error before the next enable.
FERR_CASES  := ferr_twice_ahead ferr_reenable_abort
FERR_RED    := ferr_reduced_twice_ahead ferr_reduced_reenable_abort

TOP_CASES   += $(FERR_CASES)
RED_CASES   += $(FERR_RED)
