# ============================================================================
# fp_cases.mk  MXFP8 and MXFP4 case lists
# ============================================================================

# Every format pair of TMATMUL, MXFP8 output, the corners of the new formats,
# the softmax chain on MXFP8 scores, V append in each pair of formats, random
# commands, a load error in an MXFP4 weight tensor and four-bit tiles of odd
# row counts with non-zero padding (fp_pad4, fp_mm_partial). The cases are
# written by dv/model/gen_fp_cases.py.
FP_CASES      := fp_mm_pairs_a fp_mm_pairs_b fp_mm_fp8_out fp_mm_corners fp_post_corners \
                 fp_reduce_corners fp_softmax_causal fp_v_append fp_store_all_codes \
                 fp_rand_s1 fp_rand_s2 fp_rand_s3 fp_err_axi_then_clean fp_pad4 fp_mm_partial
FP_MODES      := fp_rand_s1--backpressure fp_rand_s2--backpressure fp_rand_s3--backpressure \
                 fp_mm_corners--reset_mid
FP_SIM2_MODES := fp_rand_s2--backpressure fp_err_axi_then_clean--backpressure \
                 fp_mm_corners--reset_mid
FP_RED        := fp_reduced_pairs fp_reduced_misc

TOP_CASES     += $(FP_CASES)
TOP_MODES     += $(FP_MODES)
RED_CASES     += $(FP_RED)

# Cases that fail on the current design, in every run of them, see
# doc/known_issues.rst
FP_XFAIL      :=
fp_failing     = $(filter $(addsuffix --%,$(FP_XFAIL)) $(FP_XFAIL),$(1))
KNOWN_FAIL    += $(addprefix top-,$(call fp_failing,$(FP_CASES) $(FP_MODES))) \
                 $(addprefix sim2-,$(call fp_failing,$(FP_CASES) $(FP_SIM2_MODES))) \
                 $(addprefix reduced-,$(call fp_failing,$(FP_RED))) \
                 $(addprefix sim2-reduced-,$(call fp_failing,$(FP_RED)))
