# ============================================================================
# pnr.mk  Place and route of the units on ASAP7 (outside CI)
# ============================================================================
PNR_UNITS     ?= cpr_csr cpr_red cpr_tmu cpr_dma cpr_cmd cpr_acc cpr_lut \
                 cpr_ppa cpr_gbuf cpr_mpa
PNR_CORES     ?= 2
PNR_THREADS    = $(PNR_CORES)
PNR_DIR       := syn/pnr
PNR_OUT        = $(abspath $(BUILD))/pnr

# $(call pnr_flow,UNIT,TARGETS): one call of the OpenROAD flow on a unit
# The flow is a make of its own, so the variables of this make are not
# passed down to it. It is called by name, not as $(MAKE), so that make -n
# lists the call instead of running it.
PNR_MAKE      ?= make
pnr_flow = MAKEFLAGS= $(PNR_MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath $(PNR_DIR)/config.mk) UNIT=$(1) \
           WORK_HOME=$(PNR_OUT)/$(1) FLOW_HOME=$(FLOW_HOME) \
           SYNTH_NETLIST_FILES=$(PNR_OUT)/$(1)/synth/$(1).v \
           NUM_CORES=$(PNR_CORES) $(pnr_flow_vars) $(2)

.PHONY: pnr

pnr: $(addprefix pnr-,$(PNR_UNITS))

# Every step is run again on each call, starting from empty folders.
pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_OUT)/$*
	mkdir -p $(PNR_OUT)/$*
	date +%s > $(PNR_OUT)/$*/start
	$(call pnr_synth_run,$*,$(PNR_DIR)/cpr_unit.sdc,$(PNR_OUT)/$*/synth,$(RTL_F))
	set -o pipefail; $(call pnr_flow,$*,finish) 2>&1 | tee $(PNR_OUT)/$*/flow.log
	set -o pipefail; PNR_START=$$(cat $(PNR_OUT)/$*/start) \
	  PNR_SUMMARY=$(PNR_OUT)/$*/summary.rpt \
	  $(call pnr_flow,$*,run RUN_SCRIPT=$(abspath $(PNR_DIR)/signoff.tcl)) 2>&1 \
	  | tee $(PNR_OUT)/$*/signoff.log
