# ============================================================================
# gls.mk  Reduced gate netlist in the second simulator
# ============================================================================
# The netlist of make synth-reduced runs the reduced cases from unknown
# registers, with the ASAP7 cell models and the project's macro models. Each
# case must pass and the control outputs must be known on every cycle after
# the reset input is released.

GLS_CASES    ?= $(RED_CASES)
GLS_F        := dv/gls/gls.f
GLS_NETLIST  := $(BUILD)/synth-reduced/cpr_npu.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) \
                $(wildcard $(GLS_CELL_DIR)/empty.v)

$(GLS_NETLIST): $(wildcard rtl/*/*.sv) $(RTL_RED_F) syn/cpr_npu.sdc syn/asap7_macros.sv
	$(call synth_run,$(BUILD)/synth-reduced,$(RTL_RED_F),cpr_npu)

.PHONY: gls gls-cells
gls: $(addprefix gls-case-,$(GLS_CASES))
	@echo "PASS gls"

# Five RVT libraries and the file of empty physical cells
gls-cells:
	@[ $(words $(GLS_CELLS)) -eq 6 ] || \
	  { echo "FAIL gls: ASAP7 cell models not found in '$(GLS_CELL_DIR)'"; exit 1; }

gls-case-%: $(GLS_NETLIST) gls-cells
	@mkdir -p $(SIM2_CACHE)
	@$(RUN) gls-$* $(BUILD)/logs/gls-$*.log pass \
	  $(call gls_run,$(GLS_F),$(GLS_NETLIST) $(GLS_CELLS),tb_top,1,+case=$(CASES_DIR)/$* +mode=normal)
	@grep -q '^KNOWN gls' $(BUILD)/logs/gls-$*.log || \
	  { echo "FAIL gls-$*: no line of the control-output check in $(BUILD)/logs/gls-$*.log"; exit 1; }
	@grep '^NOTE gls' $(BUILD)/logs/gls-$*.log | sed 's/^/    /'
