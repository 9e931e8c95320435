# ============================================================================
# s4vred.mk  REDUCE, function, softmax and RMSNorm case lists
# ============================================================================

RED_FN_CASES := reduce_max_fi32 reduce_max_mx8 reduce_sum reduce_sumsq reduce_masked \
                reduce_long reduce_groups reduce_malformed reduce_rand_s1 reduce_rand_s2 \
                fn_exp fn_recip fn_rsqrt fn_silu fn_table_order fn_two_cores \
                softmax_causal rmsnorm_512
RED_FN_MODES := reduce_rand_s1--backpressure reduce_long--backpressure \
                reduce_malformed--backpressure fn_table_order--backpressure \
                softmax_causal--backpressure

TOP_CASES    += $(RED_FN_CASES)
TOP_MODES    += $(RED_FN_MODES)
RED_CASES    += reduced_reduce reduced_fn
