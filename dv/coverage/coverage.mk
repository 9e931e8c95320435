# ============================================================================
# coverage.mk  Line and branch coverage of the RTL
# ============================================================================
# Included from the Makefile after its test rules, whose variables it reuses.
# Every testbench is built a second time with coverage counters and runs the
# same cases with the same plusargs as make test. A test that fails, or ends
# without writing its counts, adds nothing to the merged figures.

COV_DIR       := $(BUILD)/coverage
COV_DAT       := $(COV_DIR)/dat
COV_LOGS      := $(COV_DIR)/logs
COV_FLAGS     := --coverage-line --coverage-user
COV_MERGE     ?= verilator_coverage
COV_TARGET    ?= 90
COV_EXCLUDE   := dv/coverage/exclusions.txt
COV_JOBS      ?= $(NPROC)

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

.PHONY: coverage coverage-run coverage-report

# ============================================================================
# Run, merge and summarize
# ============================================================================
coverage:
	@rm -rf $(COV_DAT) $(COV_LOGS) $(COV_DIR)/annotated
	@mkdir -p $(COV_DAT) $(COV_LOGS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(COV_JOBS) coverage-run; status=$$?; \
	echo "coverage runs took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report || status=1; \
	exit $$status

# Merges and summarizes the counts already in $(COV_DAT). After a full run,
# make coverage-run with a few tests selected replaces their counts only.
coverage-report:
	@rm -rf $(COV_DIR)/annotated
	@$(COV_MERGE) --write $(COV_DIR)/merged.dat $(COV_DAT)/*.dat > $(COV_LOGS)/merge.log 2>&1 \
	  || { cat $(COV_LOGS)/merge.log; exit 1; }
	@$(PYTHON) dv/coverage/summarize.py \
	  --merged $(COV_DIR)/merged.dat \
	  --runs $(COV_DAT) \
	  --filelist $(RTL_F) \
	  --filelist $(RTL_RED_F) \
	  --exclusions $(COV_EXCLUDE) \
	  --target $(COV_TARGET) \
	  --tool $(COV_MERGE) \
	  --out $(COV_DIR)

coverage-run: $(if $(COV_TOP)$(COV_MODES),$(COV_TOP_BIN)) $(if $(COV_RED),$(COV_TOP_RED_BIN)) \
              $(addprefix cov-unit-,$(COV_UNITS)) $(addprefix cov-unit-reduced-,$(COV_UNITS_RED)) \
              $(addprefix cov-func-,$(COV_FUNC)) $(addprefix cov-core-,$(COV_CORE)) \
              $(addprefix cov-top-case-,$(COV_TOP)) $(addprefix cov-top-mode-,$(COV_MODES)) \
              $(addprefix cov-red-case-,$(COV_RED))

# $(call cov_run,NAME,EXPECT,COMMAND): run one test and keep its counts only
# if it passed, with the list of sources its build read
cov_run = \
  rm -f $(COV_DAT)/$(1).*; \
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
