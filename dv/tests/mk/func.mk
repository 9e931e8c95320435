# ============================================================================
# func.mk  Cases that still expect the function stage to be unsupported
# ============================================================================
# These cases use a function or a table load as their unsupported command,
# which the decoder now accepts, so their jobs complete instead of aborting
# (doc/known_issues.rst, Failing tests).
FUNC_STALE  := abort_unsup_post abort_unsup_tmatmul abort_unsup_busy pp_err_function
KNOWN_FAIL  += $(foreach c,$(FUNC_STALE),top-$(c) top-$(c)--backpressure sim2-$(c))
