# ============================================================================
# mutants.mk  Mutant runs on copies of the tree
# ============================================================================
# Included by the Makefile, and named again with -f by run_mutants.py inside
# each copy, so it guards against a second inclusion.
ifndef MUTANTS_MK
MUTANTS_MK := 1

# Copies at once and the NPROC of each. Verilator and the simulation run on
# one core, so the copies together may ask for half as many cores again as
# the machine has. An NPROC given to make is passed to every copy.
MUTANT_JOBS  ?= $(shell echo $$(( $$(nproc) * 3 / 4 > 0 ? $$(nproc) * 3 / 4 : 1 )))
MUTANT_CORES ?= $(shell echo $$(( $$(nproc) * 3 / 2 )))
MUTANT_NPROC := $(if $(filter command line environment,$(origin NPROC)),$(NPROC),2)

# Seconds and peak GB of one copy at NPROC=2, which order the runs (longest
# first) and share out the memory. The first pattern that matches counts, and
# other targets count as 40 s and 1 GB.
MUTANT_COSTS := test-unit-func=340:4 test-unit-core-r8_in0s_8x8=100:1 test-unit-core-*=160:5 \
                test-unit-acc=100:1 test-unit-lut=90:1 test-unit-cmd=70:3

.PHONY: mutants mutants-equiv test-unit-core-cases

# Rows whose status is ci
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(abspath $(BUILD))/mutants -j $(MUTANT_JOBS) \
	  --cores $(MUTANT_CORES) --nproc $(MUTANT_NPROC) $(addprefix --cost ',$(addsuffix ',$(MUTANT_COSTS)))

# Proofs of the rows whose status is equivalent, or of those in EQUIV_IDS.
# With EQUIV_CONTROL, the same proofs on those killed rows, which must fail.
mutants-equiv:
	$(PYTHON) dv/mutants/equiv/run_equiv.py --build $(abspath $(BUILD))/mutants/equiv \
	  $(if $(EQUIV_IDS),--ids $(EQUIV_IDS)) $(if $(EQUIV_CONTROL),--control $(EQUIV_CONTROL))

# ============================================================================
# Core cases one at a time
# ============================================================================
# The core testbench with the Verilator options of dv/unit/core/run_core.sh,
# but its C++ compiled without optimization. The largest generated file takes
# over ten minutes at the default level and about one at -O0, while each case
# simulates in about a second either way.
CORE_CASE_DIR     := dv/tests/cases
CORE_CASES        ?= $(filter-out $(KNOWN_FAIL),$(notdir $(wildcard $(CORE_CASE_DIR)/core_*)))
CORE_DEFINE_full    :=
CORE_DEFINE_reduced := +define+CPR_REDUCED

core_field = $(shell awk '$$1 == "$(2)" { $$1 = ""; print }' $(CORE_CASE_DIR)/core_$(1)/tb.args)

# Verilator exits before the C++ build starts, which frees 0.85 GB.
core_case_build = ($(VERILATOR) --cc --exe --main --timing --assert -Wall -j $(NPROC) \
                    --top-module tb_core -f dv/unit/core/core.f $(2) --Mdir $(1)/obj -o ../tb && \
                    $(MAKE) --no-print-directory -C $(1)/obj -f Vtb_core.mk -j $(NPROC) \
                    OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0) \
                  > $(1)/build.log 2>&1 || (tail -20 $(1)/build.log; exit 1)

$(BUILD)/unit/core-case/%/tb: $(wildcard rtl/*/*.sv dv/unit/core/*)
	@mkdir -p $(@D)
	$(call core_case_build,$(@D),$(CORE_DEFINE_$*))

# test-unit-core-k1 runs the case core_k1 on the build its tb.args names
.SECONDEXPANSION:
test-unit-core-%: $$(BUILD)/unit/core-case/$$(strip $$(call core_field,$$*,build))/tb
	@dv/bin/run_test core_$* $(BUILD)/logs/core-case-$*.log pass \
	  $< +case=$(CORE_CASE_DIR)/core_$* $(call core_field,$*,args)

# Every case of CORE_CASES but the known issues, going on after a failure
test-unit-core-cases: $(BUILD)/unit/core-case/full/tb $(BUILD)/unit/core-case/reduced/tb
	@status=0; \
	for name in $(CORE_CASES); do \
	  variant=$$(awk '$$1 == "build" { print $$2 }' $(CORE_CASE_DIR)/$$name/tb.args); \
	  args=$$(awk '$$1 == "args" { $$1 = ""; print }' $(CORE_CASE_DIR)/$$name/tb.args); \
	  dv/bin/run_test $$name $(BUILD)/logs/core-case-$${name#core_}.log pass \
	    $(BUILD)/unit/core-case/$$variant/tb +case=$(CORE_CASE_DIR)/$$name $$args || status=1; \
	done; \
	exit $$status

endif
