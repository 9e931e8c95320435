# ============================================================================
# pnr.mk  Place and route on ASAP7 (outside CI)
# ============================================================================
PNR_UNITS     ?= cpr_csr cpr_red cpr_tmu cpr_dma cpr_cmd cpr_acc cpr_lut \
                 cpr_ppa cpr_gbuf cpr_mpa
PNR_CORES     ?= 3
PNR_THREADS    = $(PNR_CORES)
PNR_DIR       := syn/pnr
PNR_OUT        = $(abspath $(BUILD))/pnr
PNR_RED_OUT    = $(PNR_OUT)/reduced
PNR_RED_NET    = $(PNR_RED_OUT)/synth/cpr_npu.v
PNR_RED_READ   = $(PNR_RED_OUT)/results/asap7/cpr_npu/base/1_2_yosys.v

# $(call pnr_flow,UNIT,WORK,TARGETS): one call of the OpenROAD flow
# The flow is a make of its own, so the variables of this make are not
# passed down to it. It is called by name, not as $(MAKE), so that make -n
# lists the call instead of running it. The netlist of synthesis is named
# with -o, so that a later call does not synthesize again.
PNR_MAKE      ?= make
pnr_flow = MAKEFLAGS= $(PNR_MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath $(PNR_DIR)/config.mk) UNIT=$(1) \
           WORK_HOME=$(2) FLOW_HOME=$(FLOW_HOME) \
           SYNTH_NETLIST_FILES=$(2)/synth/$(1).v \
           -o $(2)/results/asap7/$(1)/base/1_2_yosys.v \
           -o $(2)/results/asap7/$(1)/base/1_2_yosys.sdc \
           NUM_CORES=$(PNR_CORES) $(pnr_flow_vars) $(3)

# $(call pnr_layout,UNIT,WORK): flow and checks on the netlist WORK/synth
define pnr_layout
	@test -n "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set"; exit 1; }
	rm -rf $(2)/logs $(2)/objects $(2)/reports $(2)/results $(2)/summary.rpt
	mkdir -p $(2)/results/asap7/$(1)/base
	cp $(2)/synth/$(1).v $(2)/results/asap7/$(1)/base/1_2_yosys.v
	cp $(or $(SDC_$(1)),$(SDC_UNIT)) $(2)/results/asap7/$(1)/base/1_2_yosys.sdc
	date +%s > $(2)/start
	set -o pipefail; $(call pnr_flow,$(1),$(2),finish) 2>&1 | tee $(2)/flow.log
	set -o pipefail; PNR_START=$$(cat $(2)/start) PNR_SUMMARY=$(2)/summary.rpt \
	  $(call pnr_flow,$(1),$(2),run RUN_SCRIPT=$(abspath $(PNR_DIR)/signoff.tcl)) 2>&1 \
	  | tee $(2)/signoff.log
endef

# The constraints that config.mk gives the flow
SDC_cpr_npu    = syn/cpr_npu.sdc
SDC_UNIT       = $(PNR_DIR)/cpr_unit.sdc

.PHONY: pnr pnr-units

# ============================================================================
# Reduced top level
# ============================================================================
# The layout starts from the hierarchy of module netlists that make
# equivalence-reduced proved equal to the RTL, checked against its proofs
# before it is copied in.
pnr: $(PNR_RED_NET)
	$(call pnr_layout,cpr_npu,$(PNR_RED_OUT))

$(PNR_RED_NET): $(EQ_RED_NET)
	$(call eq_tree_check,$(EQ_DIR)/reduced,$(EQ_RED_NET_DIR),$<)
	mkdir -p $(@D)
	cp $< $@

# ============================================================================
# Full-size units
# ============================================================================
pnr-units: $(addprefix pnr-,$(PNR_UNITS))

# Every step is run again on each call, starting from empty folders.
pnr-%:
	rm -rf $(PNR_OUT)/$*
	$(call pnr_synth_run,$*,$(SDC_UNIT),$(PNR_OUT)/$*/synth,$(RTL_F))
	$(call pnr_layout,$*,$(PNR_OUT)/$*)
