# ============================================================================
# red.mk  Reduction unit: cases that still expect REDUCE to be unsupported
# ============================================================================
# These abort cases end a job on a REDUCE that their expected values take as
# unsupported. REDUCE now runs, so the job does not abort until the model
# picks another unsupported command (doc/known_issues.rst).
RED_UNSUP_CASES := abort_unsup_reduce abort_log_overflow
KNOWN_FAIL      += $(foreach c,$(RED_UNSUP_CASES),top-$(c) top-$(c)--backpressure sim2-$(c))
