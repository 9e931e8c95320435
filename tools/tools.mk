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

# ============================================================================
# Presence check
# ============================================================================
.PHONY: tool-check
tool-check:
	@for t in $(SIM2) $(ELAB_TOOL) $(SYNTH_TOOL) $(EQ_TOOL); do \
	  command -v $$t >/dev/null || { echo "FAIL: $$t not found"; exit 1; }; \
	done
