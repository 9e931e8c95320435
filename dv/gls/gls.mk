# ============================================================================
# gls.mk  Reduced gate netlist in the second simulator
# ============================================================================
# The netlist of make synth-reduced, or with GLS_FROM=pnr the routed netlist
# of make pnr, runs the reduced cases from unknown registers, with the ASAP7
# cell models and the project's macro models. Each case must pass and the
# control outputs must be known on every cycle after the reset input is
# released.

GLS_CASES    ?= $(RED_CASES)
GLS_F        := dv/gls/gls.f
GLS_FROM     ?= synth
GLS_NET_synth = $(BUILD)/synth-reduced/cpr_npu.v
GLS_NET_pnr   = $(PNR_RED_OUT)/results/asap7/cpr_npu/base/6_final.v
GLS_NETLIST   = $(GLS_NET_$(GLS_FROM))
GLS_TAG_synth = gls
GLS_TAG_pnr   = gls-routed
GLS_TAG       = $(GLS_TAG_$(GLS_FROM))
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) \
                $(wildcard $(GLS_CELL_DIR)/empty.v)

$(GLS_NET_synth): $(wildcard rtl/*/*.sv) $(RTL_RED_F) syn/cpr_npu.sdc syn/asap7_macros.sv
	$(call synth_run,$(BUILD)/synth-reduced,$(RTL_RED_F),cpr_npu)

# The layout is not started from here, as it takes far longer than the cases.
$(GLS_NET_pnr):
	@echo "FAIL $(GLS_TAG): no routed netlist $@, run make pnr first"; exit 1

.PHONY: gls gls-routed gls-cells
ifeq ($(GLS_NETLIST),)
  $(error GLS_FROM is synth or pnr)
endif

gls: $(addprefix gls-case-,$(GLS_CASES))
	@echo "PASS $(GLS_TAG)"

gls-routed:
	$(MAKE) --no-print-directory gls GLS_FROM=pnr

# Five RVT libraries and the file of empty physical cells
gls-cells:
	@[ $(words $(GLS_CELLS)) -eq 6 ] || \
	  { echo "FAIL gls: ASAP7 cell models not found in '$(GLS_CELL_DIR)'"; exit 1; }

gls-case-%: $(GLS_NETLIST) gls-cells
	@mkdir -p $(SIM2_CACHE)
	@$(RUN) $(GLS_TAG)-$* $(BUILD)/logs/$(GLS_TAG)-$*.log pass \
	  $(call gls_run,$(GLS_F),$(GLS_NETLIST) $(GLS_CELLS),tb_top,1,+case=$(CASES_DIR)/$* +mode=normal)
	@grep -q '^KNOWN gls' $(BUILD)/logs/$(GLS_TAG)-$*.log || \
	  { echo "FAIL $(GLS_TAG)-$*: no line of the control-output check in $(BUILD)/logs/$(GLS_TAG)-$*.log"; exit 1; }
	@grep '^NOTE gls' $(BUILD)/logs/$(GLS_TAG)-$*.log | sed 's/^/    /'
