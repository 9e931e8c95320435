# ============================================================================
# tools.mk  Commands of the installed EDA tools
# ============================================================================
# Every command, option and message of the four installed tools lives in this
# folder. The Makefile calls them only through the names defined here.

# ============================================================================
# Second simulator
# ============================================================================
SIM2          ?= poppy
SIM2_CACHE    ?= $(BUILD)/sim2-cache

# $(call sim2_run,FILELIST,TOP,SEED,PLUSARGS)
sim2_run = $(SIM2) sim -f $(1) --top $(2) --seed $(3) --cache $(SIM2_CACHE) $(4)

# $(call sim2_run_random,FILELIST,TOP,SEED,PLUSARGS): flops start random
sim2_run_random = $(SIM2) sim -f $(1) --top $(2) --seed $(3) --cache $(SIM2_CACHE) \
                  --two-state=random:$(3) --two-state-module cpr_npu $(4)

# $(call gls_run,FILELIST,NETLIST_AND_CELLS,TOP,SEED,PLUSARGS): a gate netlist
# in four states from unknown registers, cell timing off
gls_run = $(SIM2) sim -f $(1) $(2) --top $(3) --seed $(4) -nospecify --timescale 1ns/1ps \
          --cache $(SIM2_CACHE) $(5)

# ============================================================================
# Design-rule elaboration
# ============================================================================
ELAB_TOOL     ?= gatesyn
ELAB_BOXES    := fakeram7_256x256 fakeregfile_32x46

# $(call elab_run,TOP,FILELIST,DEFINES)
elab_run = $(ELAB_TOOL) lint --top $(1) --rules chip --no-latches --check-all \
           $(foreach b,$(ELAB_BOXES),--blackbox $(b)) --ours syn/asap7_macros.sv \
           $(3) -f $(2)

# ============================================================================
# Synthesis
# ============================================================================
SYNTH_TOOL    ?= gatesyn

# $(call synth_run,OUTDIR,FILELIST,TOP): reports and log in OUTDIR
# Latches, undriven nets and open inputs are only warnings there, so the log
# is searched for them. The area shares are then read from units.rpt.
synth_run = mkdir -p $(1) && set -o pipefail && \
            $(SYNTH_TOOL) tools/synth.tcl $(1) $(2) $(3) 2>&1 | tee $(1)/synth.log && \
            ! grep -E '\[(SV-22[67]|WIR-00[134])\]' $(1)/synth.log && \
            awk -f syn/area_share.awk $(1)/units.rpt

# ============================================================================
# Place and route
# ============================================================================
# Units are synthesized by flags at the slow corner, as make synth does, and
# the netlist is handed to the OpenROAD flow, whose steps the router runs.
PNR_SYNTH_TOOL ?= gatesyn
PNR_TOOL       ?= laypnr
PNR_EXE        ?= $(shell command -v $(PNR_TOOL))
PNR_THREADS    ?= 2

ASAP7_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF_DIR   = $(FLOW_HOME)/platforms/asap7/lef
PNR_SYNTH_LIBS  = $(addprefix $(ASAP7_LIB_DIR)/, \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  $(addsuffix .lib,$(ELAB_BOXES)))
PNR_SYNTH_LEFS  = $(addprefix $(ASAP7_LEF_DIR)/, \
                  asap7_tech_1x_201209.lef asap7sc7p5t_28_R_1x_220121a.lef \
                  $(addsuffix .lef,$(ELAB_BOXES)))
PNR_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call pnr_synth_run,TOP,SDC,OUTDIR,FILELIST): netlist OUTDIR/TOP.v
# The standard cells come first, because the first library sets the time
# unit. Latches, undriven nets and open inputs only warn, so the log is
# searched for them.
pnr_synth_run = mkdir -p $(3) && set -o pipefail && \
                $(PNR_SYNTH_TOOL) --top $(1) $(addprefix --lib ,$(PNR_SYNTH_LIBS)) \
                $(addprefix --lef ,$(PNR_SYNTH_LEFS)) \
                $(foreach c,$(PNR_DONT_USE),--dont-use '$(c)') \
                --sdc $(2) --same-polarity --no-loops --reset i_rst_n \
                --mem-max-bits 8192 --threads $(PNR_THREADS) \
                $(foreach b,$(ELAB_BOXES),--blackbox $(b)) \
                --stat $(3)/cells.rpt --stages $(3)/stages -o $(3)/$(1).v \
                -f $(4) syn/asap7_macros.sv 2>&1 | tee $(3)/synth.log && \
                ! grep -E '\[(SV-22[67]|WIR-00[134])\]' $(3)/synth.log

# Variables given to the OpenROAD flow
pnr_flow_vars   = OPENROAD_EXE=$(PNR_EXE)

# ============================================================================
# Equivalence
# ============================================================================
EQ_TOOL       ?= eqcheck

# $(call eq_synth,OUTDIR,FILELIST,TOP,PARAMETERS): netlist and stages of one
# module, synthesized as synth.tcl does
eq_synth = mkdir -p $(1) && $(SYNTH_TOOL) tools/synth_unit.tcl $(1) $(2) $(3) $(4) \
           > $(1)/synth.log 2>&1 || (tail -20 $(1)/synth.log; exit 1)

# $(call eq_prove,WORKDIR,TOP,FILELIST,NETLIST_DIR,PARAMETERS): only exit 0
# is a proof
eq_prove = tools/equivalence.sh $(1) $(2) $(3) $(4) $(5)

# $(call eq_layout,WORKDIR,TOP,SYNTH_NETLIST,ROUTED_NETLIST): registers paired
eq_layout = tools/equivalence_layout.sh $(1) $(2) $(3) $(4)

# $(call eq_tree,TABLE,UNIT,FILELIST,WORKDIR,JOBS): the modules of one unit
# along its tree, each with its children as black boxes
eq_tree = $(PYTHON) tools/equivalence_tree.py --table $(1) --unit $(2) --file-list $(3) \
          --out $(4) --jobs $(5)

# $(call eq_tree_check,WORKDIR,NETLIST_DIR,COPIES): each copy is the proved
# hierarchy of eq_tree
eq_tree_check = $(PYTHON) tools/equivalence_tree.py --out $(1) --netlist $(2) --check $(3)

# ============================================================================
# Presence check
# ============================================================================
.PHONY: tool-check
tool-check:
	@for t in $(SIM2) $(ELAB_TOOL) $(SYNTH_TOOL) $(EQ_TOOL); do \
	  command -v $$t >/dev/null || { echo "FAIL: $$t not found"; exit 1; }; \
	done
