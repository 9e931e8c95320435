# ============================================================================
# s4layer.mk  Performance runs and decoder-layer checks
# ============================================================================
# The performance cases are written into the build folder when they run,
# because their weight images take several megabytes. Each takes a few
# minutes in the simulator, so neither is in the CI lists.
PERF_DIR    := $(BUILD)/perf-cases

.PHONY: perf-mac perf-bus perf layer-cosine

$(PERF_DIR)/%/case.cfg: dv/model/gen_perf_cases.py dv/model/gen_cases.py \
                        $(wildcard dv/model/cprmodel/*.py)
	$(PYTHON) dv/model/gen_perf_cases.py --out $(PERF_DIR) $*

# MAC utilization (section 10.1), both cores, target 85 %
perf-mac: $(TOP_BIN) $(PERF_DIR)/perf_mac/case.cfg
	@$(RUN) perf-mac $(BUILD)/logs/perf-mac.log pass \
	  $(TOP_BIN) +case=$(PERF_DIR)/perf_mac +mode=normal +verilator+seed+1; \
	  status=$$?; grep '^PERF.*target' $(BUILD)/logs/perf-mac.log; exit $$status

# Read-bus occupancy of a decode step (section 10.2), target 90 %
perf-bus: $(TOP_BIN) $(PERF_DIR)/perf_bus/case.cfg
	@$(RUN) perf-bus $(BUILD)/logs/perf-bus.log pass \
	  $(TOP_BIN) +case=$(PERF_DIR)/perf_bus +mode=normal +verilator+seed+1; \
	  status=$$?; grep '^PERF.*target' $(BUILD)/logs/perf-bus.log; exit $$status

perf: perf-mac perf-bus
