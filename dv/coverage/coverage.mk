# ============================================================================
# coverage.mk  Line and branch coverage of the RTL
# ============================================================================
# Included from the Makefile after its test rules, whose variables it reuses.
# Every testbench is built a second time with coverage counters and runs the
# same cases with the same plusargs as make test. A test that fails, or ends
# without writing its counts, adds nothing to the merged figures. The tests
# are split into parts (units, core, top-cases, top-modes), each a target of
# its own that can run beside the others.

COV_DIR       := $(BUILD)/coverage
COV_PARTS_DIR := $(COV_DIR)/parts
COV_LOGS      := $(COV_DIR)/logs
COV_FLAGS     := --coverage-line --coverage-user
COV_MERGE     ?= verilator_coverage
COV_TARGET    ?= 90
COV_EXCLUDE   := dv/coverage/exclusions.txt
COV_JOBS      ?= $(NPROC)

# Each part keeps the counts of its own tests in a folder of its own, so that
# parts can run at the same time. The part is passed down to the make that
# runs its tests.
COV_PART      ?= adhoc
COV_DAT        = $(COV_DIR)/dat/$(COV_PART)

# Testbenches measured; all by default
COV_UNITS     ?= $(UNITS)
COV_UNITS_RED ?= $(UNITS_RED)
COV_FUNC      ?= $(notdir $(wildcard $(CASES_DIR)/func_*))
COV_CORE      ?= $(notdir $(wildcard $(CASES_DIR)/core_*))
COV_TOP       ?= $(TOP_CASES)
COV_MODES     ?= $(TOP_MODES)
COV_RED       ?= $(RED_CASES)

# Top-level builds, which take longest and are started first
COV_TOP_BIN     := $(COV_DIR)/top/Vtb_top
COV_TOP_RED_BIN := $(COV_DIR)/top-reduced/Vtb_top

# The core testbench is built as dv/unit/core/run_core.sh builds it
COV_CORE_F     := dv/unit/core/core.f
COV_CORE_FLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(NPROC)

# The function-stage testbench as dv/unit/func/run_func.sh builds it
COV_FUNC_F     := dv/unit/func/func.f
COV_FUNC_FLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(NPROC) $(VL_OPT)

# ============================================================================
# Parts
# ============================================================================
COV_PARTS      := units core top-cases top-modes
COV_TESTS_units     := $(addprefix cov-unit-,$(COV_UNITS)) $(addprefix cov-unit-reduced-,$(COV_UNITS_RED))
COV_TESTS_core      := $(addprefix cov-func-,$(COV_FUNC)) $(addprefix cov-core-,$(COV_CORE))
COV_TESTS_top-cases := $(addprefix cov-top-case-,$(COV_TOP)) $(addprefix cov-red-case-,$(COV_RED))
COV_TESTS_top-modes := $(addprefix cov-top-mode-,$(COV_MODES))

# Builds that two parts share are made by the calling make, once
COV_BUILDS_units     :=
COV_BUILDS_core      :=
COV_BUILDS_top-cases := $(if $(COV_TOP),$(COV_TOP_BIN)) $(if $(COV_RED),$(COV_TOP_RED_BIN))
COV_BUILDS_top-modes := $(if $(COV_MODES),$(COV_TOP_BIN))

.PHONY: coverage coverage-report $(addprefix coverage-,$(COV_PARTS)) \
        $(addprefix coverage-tests-,$(COV_PARTS))

# ============================================================================
# Whole run: every part, then the summary
# ============================================================================
coverage:
	@rm -rf $(COV_DIR)/dat $(COV_PARTS_DIR) $(COV_LOGS) $(COV_DIR)/annotated
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(COV_JOBS) \
	  $(addprefix coverage-,$(COV_PARTS)); status=$$?; \
	echo "coverage parts took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report || status=1; \
	exit $$status

# One part: its tests, then the merge of their counts into parts/PART.dat and
# a status line in parts/PART.done. The part's old files go first, so that a
# part that stops midway leaves no data file behind.
define cov_part_rules
coverage-$(1): $$(COV_BUILDS_$(1))
	@rm -rf $$(COV_DIR)/dat/$(1) $$(COV_PARTS_DIR)/$(1).*
	@mkdir -p $$(COV_DIR)/dat/$(1) $$(COV_PARTS_DIR) $$(COV_LOGS)
	@start=$$$$(date +%s); \
	$$(MAKE) --no-print-directory -f $$(firstword $$(MAKEFILE_LIST)) -k COV_PART=$(1) \
	  coverage-tests-$(1); status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	dats=$$$$(ls $$(COV_DIR)/dat/$(1)/*.dat 2> /dev/null); \
	tests=$$$$(echo $$$$dats | wc -w); \
	if [ $$$$tests -eq 0 ]; then \
	  echo "FAIL   coverage-$(1): no test left counts"; exit 1; \
	fi; \
	$$(COV_MERGE) --write $$(COV_PARTS_DIR)/$(1).dat $$$$dats > $$(COV_LOGS)/merge-$(1).log 2>&1 \
	  || { cat $$(COV_LOGS)/merge-$(1).log; rm -f $$(COV_PARTS_DIR)/$(1).dat; exit 1; }; \
	echo "part $(1) status $$$$status tests $$$$tests seconds $$$$seconds" > $$(COV_PARTS_DIR)/$(1).done; \
	echo "coverage-$(1): $$$$tests tests merged in $$$$seconds s, status $$$$status"; \
	exit $$$$status

coverage-tests-$(1): $$(COV_TESTS_$(1))
endef
$(foreach p,$(COV_PARTS),$(eval $(call cov_part_rules,$(p))))

# ============================================================================
# Summary of the parts
# ============================================================================
# Fails on a part that has not run whole, a data file that is missing or
# cannot be read, a missed cover point, or a figure below the target.
coverage-report:
	@rm -rf $(COV_DIR)/annotated
	@mkdir -p $(COV_LOGS)
	@parts=""; for part in $(COV_PARTS); do \
	  [ -f $(COV_PARTS_DIR)/$$part.dat ] && parts="$$parts $(COV_PARTS_DIR)/$$part.dat"; \
	done; \
	[ -n "$$parts" ] || { echo "FAIL coverage summary: no part has a data file in $(COV_PARTS_DIR)"; exit 1; }; \
	$(COV_MERGE) --write $(COV_DIR)/merged.dat $$parts > $(COV_LOGS)/merge.log 2>&1 \
	  || { cat $(COV_LOGS)/merge.log; exit 1; }
	@$(PYTHON) dv/coverage/summarize.py \
	  --merged $(COV_DIR)/merged.dat \
	  $(foreach p,$(COV_PARTS),--part $(p)) \
	  --parts-dir $(COV_PARTS_DIR) \
	  --runs-root $(COV_DIR)/dat \
	  --filelist $(RTL_F) \
	  --filelist $(RTL_RED_F) \
	  --exclusions $(COV_EXCLUDE) \
	  --target $(COV_TARGET) \
	  --tool $(COV_MERGE) \
	  --out $(COV_DIR)

# $(call cov_run,NAME,EXPECT,COMMAND): run one test and keep its counts only
# if it passed, with the list of sources its build read
cov_run = \
  mkdir -p $(COV_DAT) $(COV_LOGS); rm -f $(COV_DAT)/$(1).*; \
  verdict=$$($(RUN) $(1) $(COV_LOGS)/$(1).log $(2) $(3) \
    +verilator+coverage+file+$(COV_DAT)/$(1).dat); status=$$?; \
  echo "$$verdict"; \
  if [[ $$status -ne 0 || $$verdict == XFAIL* ]]; then \
    [[ -f $(COV_DAT)/$(1).dat ]] && mv $(COV_DAT)/$(1).dat $(COV_DAT)/$(1).failed; \
    echo "$(1) failed, counts not merged" > $(COV_DAT)/$(1).missing; \
  elif [[ ! -s $(COV_DAT)/$(1).dat ]]; then \
    echo "FAIL   $(1): passed but wrote no coverage data"; \
    echo "$(1) passed but wrote no coverage data" > $(COV_DAT)/$(1).missing; \
    status=1; \
  else \
    cat $(dir $(firstword $(3)))obj/*__ver.d > $(COV_DAT)/$(1).deps || status=1; \
  fi; \
  exit $$status

# ============================================================================
# Unit testbenches
# ============================================================================
define cov_unit_rules
$(COV_DIR)/unit/$(1)/V$(UNIT_TOP_$(1)): $$(wildcard rtl/*/*.sv $$(dir $(UNIT_F_$(1)))*) $(UNIT_F_$(1))
	@mkdir -p $$(@D)
	$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -f $(UNIT_F_$(1)) $(UNIT_EXTRA_$(1)) \
	  --top-module $(UNIT_TOP_$(1)) -Mdir $$(@D)/obj -o ../V$(UNIT_TOP_$(1)) > $$(@D)/build.log 2>&1 \
	  || (tail -40 $$(@D)/build.log; exit 1)

cov-unit-$(1): $(COV_DIR)/unit/$(1)/V$(UNIT_TOP_$(1)) $(UNIT_DEPS_$(1))
	@$$(call cov_run,unit-$(1),$$(call expect,unit-$(1)),$(COV_DIR)/unit/$(1)/V$(UNIT_TOP_$(1)) +verilator+seed+1 \
	  $(UNIT_ARGS_$(1)))
endef
$(foreach u,$(UNITS),$(eval $(call cov_unit_rules,$(u))))

define cov_unit_red_rules
$(COV_DIR)/unit-reduced/$(1)/V$(UNIT_TOP_$(1)): $$(wildcard rtl/*/*.sv $$(dir $(UNIT_F_$(1)))*) $(UNIT_F_$(1))
	@mkdir -p $$(@D)
	$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) +define+CPR_REDUCED -f $(UNIT_F_$(1)) $(UNIT_EXTRA_$(1)) \
	  --top-module $(UNIT_TOP_$(1)) -Mdir $$(@D)/obj -o ../V$(UNIT_TOP_$(1)) > $$(@D)/build.log 2>&1 \
	  || (tail -40 $$(@D)/build.log; exit 1)

cov-unit-reduced-$(1): $(COV_DIR)/unit-reduced/$(1)/V$(UNIT_TOP_$(1)) $(UNIT_DEPS_$(1))
	@$$(call cov_run,unit-reduced-$(1),$$(call expect,unit-reduced-$(1)), \
	  $(COV_DIR)/unit-reduced/$(1)/V$(UNIT_TOP_$(1)) +verilator+seed+2 $(UNIT_ARGS_$(1)))
endef
$(foreach u,$(UNITS_RED),$(eval $(call cov_unit_red_rules,$(u))))

# ============================================================================
# Core cases, each on the build its tb.args names
# ============================================================================
$(COV_DIR)/core/full/Vtb_core: $(wildcard rtl/*/*.sv dv/unit/core/*) $(COV_CORE_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_CORE_FLAGS) $(COV_FLAGS) -f $(COV_CORE_F) --top-module tb_core \
	  -Mdir $(@D)/obj -o ../Vtb_core > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(COV_DIR)/core/reduced/Vtb_core: $(wildcard rtl/*/*.sv dv/unit/core/*) $(COV_CORE_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_CORE_FLAGS) $(COV_FLAGS) -f $(COV_CORE_F) +define+CPR_REDUCED \
	  --top-module tb_core -Mdir $(@D)/obj -o ../Vtb_core > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

cov_core_field = $(shell awk '$$1 == "$(2)" { $$1 = ""; print }' $(CASES_DIR)/$(1)/tb.args)

cov-core-%: $(COV_DIR)/core/full/Vtb_core $(COV_DIR)/core/reduced/Vtb_core
	@$(if $(strip $(call cov_core_field,$*,build)),,echo "FAIL   $*: no build line in $(CASES_DIR)/$*/tb.args"; exit 1;) \
	$(call cov_run,$*,$(call expect,$*),$(COV_DIR)/core/$(strip $(call cov_core_field,$*,build))/Vtb_core \
	  +case=$(CASES_DIR)/$* $(call cov_core_field,$*,args))

# ============================================================================
# Function-stage cases, each on the build its tb.args names
# ============================================================================
$(COV_DIR)/func/full/Vtb_func: $(wildcard rtl/*/*.sv dv/unit/func/*) $(COV_FUNC_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_FUNC_FLAGS) $(COV_FLAGS) -f $(COV_FUNC_F) --top-module tb_func \
	  -Mdir $(@D)/obj -o ../Vtb_func > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(COV_DIR)/func/reduced/Vtb_func: $(wildcard rtl/*/*.sv dv/unit/func/*) $(COV_FUNC_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_FUNC_FLAGS) $(COV_FLAGS) -f $(COV_FUNC_F) +define+CPR_REDUCED \
	  --top-module tb_func -Mdir $(@D)/obj -o ../Vtb_func > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

cov-func-%: $(COV_DIR)/func/full/Vtb_func $(COV_DIR)/func/reduced/Vtb_func
	@$(if $(strip $(call cov_core_field,$*,build)),,echo "FAIL   $*: no build line in $(CASES_DIR)/$*/tb.args"; exit 1;) \
	$(call cov_run,$*,$(call expect,$*),$(COV_DIR)/func/$(strip $(call cov_core_field,$*,build))/Vtb_func \
	  +case=$(CASES_DIR)/$* +verilator+seed+1 $(call cov_core_field,$*,args))

# ============================================================================
# Top level
# ============================================================================
$(COV_TOP_BIN): $(wildcard rtl/*/*.sv dv/tb/*) $(RTL_F) $(TB_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -f $(TB_F) --top-module tb_top -Mdir $(@D)/obj \
	  -o ../Vtb_top > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(COV_TOP_RED_BIN): $(wildcard rtl/*/*.sv dv/tb/*) $(RTL_RED_F) $(TB_RED_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -f $(TB_RED_F) --top-module tb_top -Mdir $(@D)/obj \
	  -o ../Vtb_top > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

cov-top-case-%: $(COV_TOP_BIN)
	@$(call cov_run,top-$*,$(call expect,top-$*),$(COV_TOP_BIN) \
	  +case=$(CASES_DIR)/$* +mode=normal +verilator+seed+1)

cov-top-mode-%: $(COV_TOP_BIN)
	@$(call cov_run,top-$*,$(call expect,top-$*),$(COV_TOP_BIN) \
	  +case=$(CASES_DIR)/$(word 1,$(subst --, ,$*)) +mode=$(word 2,$(subst --, ,$*)) \
	  +verilator+seed+7 +verilator+rand+reset+2)

cov-red-case-%: $(COV_TOP_RED_BIN)
	@$(call cov_run,reduced-$*,$(call expect,reduced-$*),$(COV_TOP_RED_BIN) \
	  +case=$(CASES_DIR)/$* +mode=normal +verilator+seed+1)
