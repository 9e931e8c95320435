# ============================================================================
# equivalence.mk  Synthesized netlists proved equal to their RTL
# ============================================================================
# Each unit is synthesized on its own from the full-size file list, with the
# settings of make synth, and proved against its RTL. The reduced top level
# is proved on the netlist of make synth-reduced, the one that make gls runs.

EQ_DIR         := $(BUILD)/equivalence
EQ_UNITS       ?= fifo csr red lut
EQ_TOP_fifo    := cpr_fifo
EQ_TOP_csr     := cpr_csr
EQ_TOP_red     := cpr_red
EQ_TOP_lut     := cpr_lut
EQ_PARAMS_fifo := WIDTH=32 DEPTH=4

# Undecided proofs, see doc/known_issues.rst
KNOWN_FAIL     += equivalence-red equivalence-lut equivalence-reduced

# Wall-clock budget of one proof in seconds. A spent budget fails the proof.
EQ_BUDGET_S    ?= 1800
export EQ_BUDGET_S

.PHONY: equivalence equivalence-reduced
equivalence: $(addprefix equivalence-unit-,$(EQ_UNITS))
	@echo "PASS equivalence"

equivalence-unit-%:
	$(call eq_synth,$(EQ_DIR)/$*/in,$(RTL_F),$(EQ_TOP_$*),$(EQ_PARAMS_$*))
	@$(RUN) equivalence-$* $(BUILD)/logs/equivalence-$*.log $(call expect,equivalence-$*) \
	  $(call eq_prove,$(EQ_DIR)/$*,$(EQ_TOP_$*),$(RTL_F),$(EQ_DIR)/$*/in,$(EQ_PARAMS_$*))

equivalence-reduced: $(BUILD)/synth-reduced/cpr_npu.v
	@$(RUN) equivalence-reduced $(BUILD)/logs/equivalence-reduced.log $(call expect,equivalence-reduced) \
	  $(call eq_prove,$(EQ_DIR)/reduced,cpr_npu,$(RTL_RED_F),$(BUILD)/synth-reduced)
