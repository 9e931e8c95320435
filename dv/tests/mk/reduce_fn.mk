# ============================================================================
# reduce_fn.mk  REDUCE, function, softmax and RMSNorm case lists
# ============================================================================

RED_FN_CASES := reduce_max_fi32 reduce_max_mx8 reduce_sum reduce_sumsq reduce_masked \
                reduce_long reduce_groups reduce_malformed reduce_rand_s1 reduce_rand_s2 \
                fn_exp fn_recip fn_rsqrt fn_silu fn_malformed fn_table_order fn_two_cores \
                softmax_causal rmsnorm_512 rmsnorm_row operand_raw
RED_FN_MODES := reduce_rand_s1--backpressure reduce_long--backpressure \
                reduce_malformed--backpressure fn_table_order--backpressure \
                softmax_causal--backpressure

TOP_CASES    += $(RED_FN_CASES)
TOP_MODES    += $(RED_FN_MODES)
RED_CASES    += reduced_reduce reduced_fn

# Both cores on the table engine and on the reduction unit at once, with the
# rates of the eight-lane engine and the shared unit
BOTH_CORES_CASES := fn_both_cores reduce_both_cores
BOTH_CORES_MODES := $(addsuffix --backpressure,$(BOTH_CORES_CASES))
TOP_CASES        += $(BOTH_CORES_CASES)
TOP_MODES        += $(BOTH_CORES_MODES)

# ============================================================================
# Function sweep through the top level against the model and float64
# ============================================================================
# Outside CI: each function's run takes one to two minutes at full size.
LUT_RTL_DIR    := $(BUILD)/lut-mape-rtl
LUT_RTL_POINTS ?= 32768
LUT_RTL_FUNCS  := exp recip rsqrt silu

.PHONY: lut-mape-rtl
lut-mape-rtl: $(TOP_FAST_BIN)
	$(PYTHON) dv/model/lut_mape_rtl.py write --out $(LUT_RTL_DIR) --points $(LUT_RTL_POINTS)
	rm -f $(foreach f,$(LUT_RTL_FUNCS),$(LUT_RTL_DIR)/lut_rtl_$(f)/seen.hex)
	@$(MAKE) --no-print-directory -k -j2 $(addprefix lut-rtl-run-,$(LUT_RTL_FUNCS)); \
	runs=$$?; \
	set -o pipefail; $(PYTHON) dv/model/lut_mape_rtl.py check --out $(LUT_RTL_DIR) \
	  | tee $(BUILD)/logs/lut-mape-rtl.log && [ $$runs -eq 0 ]

lut-rtl-run-%: $(TOP_FAST_BIN)
	@$(RUN) lut-rtl-$* $(BUILD)/logs/lut-rtl-$*.log pass \
	  $(TOP_FAST_BIN) +case=$(LUT_RTL_DIR)/lut_rtl_$* +mode=normal +verilator+seed+1 \
	  +dump=$(LUT_RTL_DIR)/lut_rtl_$*/seen.hex

