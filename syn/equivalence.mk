# ============================================================================
# equivalence.mk  Synthesized netlists proved equal to their RTL
# ============================================================================
# Each unit is proved module by module along its tree in equivalence.tbl:
# every module is synthesized alone with its children as black boxes and
# proved against its RTL, and each child is proved alone with the
# parameters that its parent gives it.

EQ_DIR         := $(BUILD)/equivalence
EQ_TABLE       := syn/equivalence.tbl
EQ_UNITS       ?= fifo csr red lut
EQ_JOBS        ?= 1
EQ_F_reduced   := $(RTL_RED_F)

# Wall-clock budget of one proof in seconds. A spent budget fails the proof.
EQ_BUDGET_S    ?= 1800
export EQ_BUDGET_S

.PHONY: equivalence equivalence-reduced equivalence-routed
equivalence: $(addprefix equivalence-unit-,$(EQ_UNITS))
	@echo "PASS equivalence"

# Once every module of a unit is equal, their netlists are joined into one
# hierarchy, EQ_DIR/UNIT/netlist/TOP.v, each renamed to the box that its
# parents hold. The folder also lists the parts with their hashes.
equivalence-unit-%:
	@rm -rf $(EQ_DIR)/$*
	@$(RUN) equivalence-$* $(BUILD)/logs/equivalence-$*.log $(call expect,equivalence-$*) \
	  $(call eq_tree,$(EQ_TABLE),$*,$(or $(EQ_F_$*),$(RTL_F)),$(EQ_DIR)/$*,$(EQ_JOBS)) \
	  --netlist $(EQ_DIR)/$*/netlist

equivalence-reduced: equivalence-unit-reduced

# The proved hierarchy of the reduced top level, which make pnr lays out. It
# is proved again only when its sources change.
EQ_RED_NET_DIR  = $(EQ_DIR)/reduced/netlist
EQ_RED_NET      = $(EQ_RED_NET_DIR)/cpr_npu.v

$(EQ_RED_NET): $(wildcard rtl/*/*.sv) $(RTL_RED_F) $(EQ_TABLE) syn/cpr_npu.sdc \
               syn/asap7_macros.sv
	@rm -rf $(EQ_DIR)/reduced
	@$(RUN) equivalence-reduced $(BUILD)/logs/equivalence-reduced.log pass \
	  $(call eq_tree,$(EQ_TABLE),reduced,$(EQ_F_reduced),$(EQ_DIR)/reduced,$(EQ_JOBS)) \
	  --netlist $(EQ_RED_NET_DIR)

# The routed netlist of make pnr is proved in two steps: against the netlist
# that its layout started from, register by register, and that netlist by
# its hash against the hierarchy whose modules make equivalence-reduced
# proved equal to the reduced RTL.
EQ_ROUTED_NET   = $(PNR_RED_OUT)/results/asap7/cpr_npu/base/6_final.v

.PHONY: equivalence-routed-layout equivalence-routed-synth
equivalence-routed: equivalence-routed-layout equivalence-routed-synth

equivalence-routed-layout:
	@test -s $(EQ_ROUTED_NET) || { echo "FAIL $@: no $(EQ_ROUTED_NET), run make pnr"; exit 1; }
	@rm -rf $(EQ_DIR)/routed-layout
	@$(RUN) $@ $(BUILD)/logs/$@.log $(call expect,$@) \
	  $(call eq_layout,$(EQ_DIR)/routed-layout,cpr_npu,$(PNR_RED_READ),$(EQ_ROUTED_NET))

equivalence-routed-synth:
	@$(RUN) $@ $(BUILD)/logs/$@.log $(call expect,$@) \
	  $(call eq_tree_check,$(EQ_DIR)/reduced,$(EQ_RED_NET_DIR),$(PNR_RED_NET) $(PNR_RED_READ))
