# ============================================================================
# knot_cases.mk  Extreme residual knot case list
# ============================================================================

# Loaded tables whose adjacent knots sit at -128 and 127, read at weights 0,
# 1, the middle and 2^W - 1 of every cell. Written by
# dv/model/gen_knot_cases.py.
KNOT_CASES  := fn_knot_extremes

TOP_CASES   += $(KNOT_CASES)
