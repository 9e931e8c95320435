# ============================================================================
# ring_cases.mk  Ring disabled while a job runs, with the next job fetched
# ============================================================================

# A long job runs while the next job of its ring has been fetched ahead, and
# the host disables the ring (interface specification, sections 6.1 and
# 6.4). The job fetched ahead must not start until the ring is enabled again,
# and never after the host has written the fetch pointer past it. Written by
# dv/model/gen_ring_cases.py, in both builds.
RING_CASES  := ring_disable_ahead ring_refetch_skip
RING_MODES  := $(addsuffix --backpressure,$(RING_CASES))
RING_RED    := ring_reduced_disable_ahead ring_reduced_refetch_skip

TOP_CASES   += $(RING_CASES)
TOP_MODES   += $(RING_MODES)
RED_CASES   += $(RING_RED)
