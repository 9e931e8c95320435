# ============================================================================
# coverage.mk  Line and branch coverage of the RTL
# ============================================================================
# Included from the Makefile after its test rules, whose variables it reuses.
# The Verilator testbenches of make test carry the coverage counters, and
# every test leaves its counts or the reason it has none in COV_DAT_DIR.
# make coverage-check merges the counts of the passing tests and judges them.

COV_DIR       := $(BUILD)/coverage
COV_MERGE     ?= verilator_coverage
COV_TARGET    ?= 90
COV_EXCLUDE   := dv/coverage/exclusions.txt
COV_TESTPLAN  := doc/testplan.rst
COV_JOBS      ?= $(NPROC)

# Every test of make test that Verilator runs, by the name it is logged under.
# Recursive, so that the case lists of later includes are taken as well.
COV_TESTS      = $(addprefix unit-,$(UNITS)) $(addprefix unit-reduced-,$(UNITS_RED)) \
                 unit-cmd-ferr-twice unit-cmd-ferr-reenable unit-cmd-ferr-reenable-again \
                 unit-cmd-ferr-move-after unit-cmd-ferr-other-ring unit-cmd-ferr-reenable-first \
                 $(notdir $(wildcard $(CASES_DIR)/core_*)) \
                 $(notdir $(wildcard $(CASES_DIR)/func_*)) \
                 $(notdir $(wildcard $(CASES_DIR)/ppa_core_*)) \
                 $(addprefix top-,$(TOP_CASES) $(TOP_MODES)) \
                 $(addprefix reduced-,$(RED_CASES) $(RED_MODES))

# Targets of make test that run them
COV_RUNS      := test-units test-top test-reduced

.PHONY: coverage coverage-check

# ============================================================================
# Whole run: the Verilator tests from empty counts, then the summary
# ============================================================================
coverage:
	@rm -rf $(COV_DAT_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(COV_JOBS) \
	  $(COV_RUNS); status=$$?; \
	echo "coverage tests took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-check || status=1; \
	exit $$status

# ============================================================================
# Summary
# ============================================================================
# Fails on a test of the lists that left neither counts nor a known-issue
# reason, a counts file that cannot be read, an empty merge, a missing
# exclusion file, an RTL file not measured, a test-plan cover point not
# reached, or a figure below the target.
coverage-check:
	@$(if $(COV_FLAGS),,echo "FAIL coverage summary: the testbenches were built with COVERAGE=0"; exit 1)
	@$(PYTHON) dv/coverage/summarize.py \
	  --tests "$(strip $(COV_TESTS))" \
	  --runs $(COV_DAT_DIR) \
	  --merged $(COV_DIR)/merged.dat \
	  --filelist $(RTL_F) \
	  --filelist $(RTL_RED_F) \
	  --exclusions $(COV_EXCLUDE) \
	  --testplan $(COV_TESTPLAN) \
	  --target $(COV_TARGET) \
	  --tool $(COV_MERGE) \
	  --out $(COV_DIR)
