# ============================================================================
# Makefile  Lint, elaboration, model checks and tests
# ============================================================================
SHELL       := /bin/bash
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:
BUILD       ?= build
PYTHON      ?= /usr/bin/python3
VERILATOR   ?= verilator
SLANG       ?= slang
NPROC       := $(shell nproc)
RUN         := dv/bin/run_test

include tools/tools.mk
-include model/model.mk

# ============================================================================
# File lists
# ============================================================================
RTL_F       := rtl/cpr_npu.f
RTL_RED_F   := rtl/cpr_npu_reduced.f
MACRO_F     := dv/macro/macro.f
TB_F        := dv/tb/tb.f
TB_RED_F    := dv/tb/tb_reduced.f

# ============================================================================
# Simulator options
# ============================================================================
# The generated C++ of a full-size build is large, and at the compiler's
# default optimization it takes over ten minutes to build. The test cases are
# short, so the testbenches are compiled without optimization and with no
# host-specific tuning.
VL_OPT      := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Line, branch and cover-point counters in every Verilator testbench, so that
# make test also gives the coverage data (dv/coverage/coverage.mk). Each test
# writes its counts to a file of its own in COV_DAT_DIR. COVERAGE=0 builds
# without counters and writes none.
COVERAGE    ?= 1
COV_DAT_DIR := $(abspath $(BUILD))/coverage/dat
COV_FLAGS   := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
VL_TB_BASE  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique -j $(NPROC)
VL_TB_FLAGS := $(VL_TB_BASE) $(VL_OPT) $(COV_FLAGS)

# The long top-level runs outside CI (performance, decoder layer, function
# sweep) take a second build of the same testbench, without counters and at
# the compiler's default optimization. It takes about twenty minutes to
# build with NPROC=2, so make test and CI never depend on it.
VL_FAST_FLAGS := $(VL_TB_BASE)
VL_LINT     := --lint-only -Wall

# Unit testbenches are verilated and compiled by two commands, so that the
# 1.5 GB that Verilator holds for tb_cmd is freed before its two largest
# generated files compile.
VL_UNIT_FLAGS := $(filter-out --binary,$(VL_TB_BASE)) --cc --exe --main $(COV_FLAGS)
VL_CXX_OPT  := $(filter-out -MAKEFLAGS,$(VL_OPT))

# $(call vl_unit,DIR,TOP,OPTIONS): DIR/VTOP built in DIR/obj, log DIR/build.log
vl_unit     = ($(VERILATOR) $(VL_UNIT_FLAGS) $(3) --top-module $(2) -Mdir $(1)/obj -o ../V$(2) && \
               $(MAKE) --no-print-directory -C $(1)/obj -f V$(2).mk -j $(NPROC) $(VL_CXX_OPT)) \
              > $(1)/build.log 2>&1 || (tail -40 $(1)/build.log; exit 1)

# ============================================================================
# Known issues: tests that run but may fail, see doc/known_issues.rst
# ============================================================================
KNOWN_FAIL  ?= core_rate_k2 core_rate_k2_fp8

expect = $(if $(filter $(1),$(KNOWN_FAIL)),xfail,pass)

# $(call run_cov,OBJ_DIR): the test runner, keeping the counts of a passing
# test of the build in OBJ_DIR
run_cov = $(RUN) $(if $(COV_FLAGS),--coverage $(COV_DAT_DIR) $(abspath $(1)))

.PHONY: all lint elab test test-model test-plan-list lut-mape probe-cmddec test-units test-unit-core test-unit-func test-unit-ppacore \
        test-unit-cmd-ferr-twice test-unit-cmd-ferr-reenable test-unit-cmd-ferr-reenable-again \
        test-unit-cmd-ferr-move-after test-unit-cmd-ferr-other-ring test-unit-cmd-ferr-reenable-first \
        test-unit-cmd-ferr-log-meet test-unit-reduced-cmd-ferr-log-meet sweep-cmd-ferr \
        test-top test-top-sim2 test-reduced sweep-cmd-moves clean help

all: lint elab test

help:
	@echo "make lint   Verilator -Wall and slang on each shipped build"
	@echo "make elab   design-rule elaboration of the whole design"
	@echo "make test   model tests, unit testbenches and top-level tests"
	@echo "make coverage-check  line, branch and cover-point summary of make test"
	@echo "make model  protocol models (outside CI)"
	@echo "make lut-mape  function-table error against float64"
	@echo "make interleave-sweep  interleaved read cases over more seeds (outside CI)"
	@echo "make probe-cmddec  random decoder commands against the model (outside CI)"
	@echo "make sweep-cmd-moves  random ring moves of the command unit over more seeds (outside CI)"
	@echo "make sweep-cmd-ferr   random fetch errors of the command unit over more seeds (outside CI)"
	@echo "make formal  proofs of the FIFO, scoreboard, sync, gbuf and stale-command blocks"
	@echo "make formal-faults  planted faults of the stale-command proof (outside CI)"
	@echo "make synth  full-size synthesis and timing (outside CI)"
	@echo "make synth-unit-MODULE  one module alone, area and timing (outside CI)"
	@echo "make pnr    place and route of the reduced top level (outside CI)"
	@echo "make pnr-units  place and route unit by unit (outside CI)"
	@echo "make gls    reduced gate netlist from unknown registers (outside CI)"
	@echo "make gls-routed  the same on the routed netlist of make pnr"
	@echo "make equivalence  units' netlists against their RTL, module by module (outside CI)"
	@echo "make equivalence-routed  routed netlist of make pnr against the RTL"

# ============================================================================
# Lint
# ============================================================================
lint:
	$(VERILATOR) $(VL_LINT) -f $(RTL_F) -f $(MACRO_F) --top-module cpr_npu
	$(VERILATOR) $(VL_LINT) -f $(RTL_RED_F) -f $(MACRO_F) --top-module cpr_npu
	$(SLANG) -q -f $(RTL_F) -f $(MACRO_F) --top cpr_npu
	$(SLANG) -q -f $(RTL_RED_F) -f $(MACRO_F) --top cpr_npu
	@echo "PASS lint"

# ============================================================================
# Elaboration: no latch, loop, undriven or multiply driven net
# ============================================================================
elab:
	$(call elab_run,cpr_npu,$(RTL_F),)
	$(call elab_run,cpr_npu,$(RTL_RED_F),)
	@echo "PASS elab"

# ============================================================================
# Tests
# ============================================================================
# The top-level tests come first, so that with -j their two builds start at
# once; every top-level test waits for them.
test: test-top test-reduced test-model test-plan-list test-units test-top-sim2
	@echo "PASS test"

# The test plan's list of every test, against the make lists
test-plan-list:
	@$(RUN) plan-list $(BUILD)/logs/plan-list.log $(call expect,plan-list) \
	  $(PYTHON) dv/tests/case_list.py --check

# Reference model
test-model:
	@$(RUN) model $(BUILD)/logs/model.log $(call expect,model) \
	  bash -c 'cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider tests && echo PASS model'

# Function-table error against float64 (section 5.10)
lut-mape:
	@mkdir -p $(BUILD)/logs
	set -o pipefail; cd dv/model && $(PYTHON) -m cprmodel.lut | tee $(abspath $(BUILD))/logs/lut-mape.log

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
UNITS       := csr gbuf ram fifo dma cmd cmddec acc tmu ppaarith requant lut red
UNIT_TOP_csr  := tb_csr
UNIT_TOP_gbuf := tb_gbuf
UNIT_TOP_ram  := tb_ram
UNIT_TOP_fifo := tb_fifo
UNIT_TOP_dma  := tb_dma
UNIT_TOP_cmd  := tb_cmd
UNIT_TOP_cmddec := tb_cmd_decode
UNIT_TOP_acc  := tb_acc
UNIT_TOP_core := tb_core
UNIT_TOP_tmu  := tb_tmu
UNIT_TOP_ppaarith := tb_ppa_arith
UNIT_TOP_requant := tb_ppa_requant
UNIT_TOP_lut  := tb_lut
UNIT_TOP_red  := tb_red
UNIT_F_csr    := dv/unit/csr/csr.f
UNIT_F_gbuf   := dv/unit/gbuf/gbuf.f
UNIT_F_ram    := dv/unit/gbuf/ram.f
UNIT_F_fifo   := dv/unit/gbuf/fifo.f
UNIT_F_dma    := dv/unit/dma/dma.f
UNIT_F_cmd    := dv/unit/cmd/cmd.f
UNIT_F_cmddec := dv/unit/cmd/cmd.f
UNIT_F_acc    := dv/unit/acc/acc.f
UNIT_F_core   := dv/unit/core/core.f
UNIT_F_tmu    := dv/unit/tmu/tmu.f
UNIT_F_ppaarith := dv/unit/ppa/arith.f
UNIT_F_requant := dv/unit/ppa/requant.f
UNIT_F_lut    := dv/unit/lut/lut.f
UNIT_F_red    := dv/unit/red/red.f
UNIT_EXTRA_csr := $(CURDIR)/dv/unit/csr/csr_header.c -CFLAGS -I$(CURDIR)/include

# Inputs written when the test runs, and the plusargs that name them
LUT_CASE      := $(BUILD)/unit/lut-cases
UNIT_DEPS_lut := $(LUT_CASE)/vectors.hex
UNIT_ARGS_lut := +case=$(LUT_CASE)

$(LUT_CASE)/vectors.hex: dv/unit/lut/gen_lut_vectors.py dv/model/cprmodel/lut.py \
                         dv/model/cprmodel/formats.py dv/model/tables/cpr_tables.hex
	$(PYTHON) dv/unit/lut/gen_lut_vectors.py --out $(LUT_CASE)

# Both build sizes' vectors are written together
RED_CASE      := $(BUILD)/unit/red-cases
UNIT_DEPS_red := $(RED_CASE)/cmds_32.hex
UNIT_ARGS_red := +case=$(RED_CASE)

$(RED_CASE)/cmds_32.hex: dv/unit/red/gen_red_vectors.py $(wildcard dv/model/cprmodel/*.py)
	$(PYTHON) dv/unit/red/gen_red_vectors.py --out $(RED_CASE)

# Both build sizes' decoder cases are written together
CMDDEC_CASE      := $(BUILD)/unit/cmddec-cases
UNIT_DEPS_cmddec := $(CMDDEC_CASE)/cases_32.hex
UNIT_ARGS_cmddec := +case=$(CMDDEC_CASE)

$(CMDDEC_CASE)/cases_32.hex: dv/unit/cmd/gen_cmd_cases.py $(wildcard dv/model/cprmodel/*.py)
	$(PYTHON) dv/unit/cmd/gen_cmd_cases.py --out $(CMDDEC_CASE)

# Random decoder probe against the model, both build sizes (outside CI)
CMDDEC_PROBE       := $(BUILD)/unit/cmddec-probe
CMDDEC_PROBE_COUNT ?= 4000
CMDDEC_PROBE_SEED  ?= 1

probe-cmddec: $(BUILD)/unit/cmddec/V$(UNIT_TOP_cmddec) $(BUILD)/unit-reduced/cmddec/V$(UNIT_TOP_cmddec)
	$(PYTHON) dv/unit/cmd/probe_cmd_cases.py --out $(CMDDEC_PROBE) --count $(CMDDEC_PROBE_COUNT) \
	  --seed $(CMDDEC_PROBE_SEED)
	set -o pipefail; for size in 32 8; do \
	  dir=unit; [ $$size = 8 ] && dir=unit-reduced; \
	  $(BUILD)/$$dir/cmddec/V$(UNIT_TOP_cmddec) +verilator+seed+1 +case=$(CMDDEC_PROBE) \
	    +verdicts=$(CMDDEC_PROBE)/verdicts_$$size.txt \
	    +verilator+coverage+file+$(CMDDEC_PROBE)/coverage_$$size.dat \
	    > $(CMDDEC_PROBE)/run_$$size.log 2>&1 || { tail -20 $(CMDDEC_PROBE)/run_$$size.log; exit 1; }; \
	  grep -h "^PASS" $(CMDDEC_PROBE)/run_$$size.log; \
	done
	set -o pipefail; $(PYTHON) dv/unit/cmd/probe_cmd_cases.py --out $(CMDDEC_PROBE) --compare \
	  | tee $(CMDDEC_PROBE)/report.txt

# A second fetch error of a job whose first error is still held, with no
# ring move between (a known issue)
test-unit-cmd-ferr-twice: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd)
	@$(call run_cov,$(BUILD)/unit/cmd/obj) unit-cmd-ferr-twice $(BUILD)/logs/unit-cmd-ferr-twice.log \
	  $(call expect,unit-cmd-ferr-twice) $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 +only=ferr_twice

# A ring enabled again during the abort of a fetch error in its running job,
# with the failed slot read good afterwards or failing again (known issues)
test-unit-cmd-ferr-reenable: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd)
	@$(call run_cov,$(BUILD)/unit/cmd/obj) unit-cmd-ferr-reenable $(BUILD)/logs/unit-cmd-ferr-reenable.log \
	  $(call expect,unit-cmd-ferr-reenable) $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 +only=ferr_reenable

test-unit-cmd-ferr-reenable-again: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd)
	@$(call run_cov,$(BUILD)/unit/cmd/obj) unit-cmd-ferr-reenable-again $(BUILD)/logs/unit-cmd-ferr-reenable-again.log \
	  $(call expect,unit-cmd-ferr-reenable-again) $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 \
	  +only=ferr_reenable_again

# The same with the failing read in the JOB's own first burst, a DECERR and
# the next job on the other ring (a known issue)
test-unit-cmd-ferr-reenable-first: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd)
	@$(call run_cov,$(BUILD)/unit/cmd/obj) unit-cmd-ferr-reenable-first $(BUILD)/logs/unit-cmd-ferr-reenable-first.log \
	  $(call expect,unit-cmd-ferr-reenable-first) $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 \
	  +only=ferr_reenable_first

# A second fetch error of a held job with the ring moved only after it, and
# a fetch error of the other ring that waits behind a held one with its ring
# moved after it (known issues)
test-unit-cmd-ferr-move-after: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd)
	@$(call run_cov,$(BUILD)/unit/cmd/obj) unit-cmd-ferr-move-after $(BUILD)/logs/unit-cmd-ferr-move-after.log \
	  $(call expect,unit-cmd-ferr-move-after) $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 \
	  +only=ferr_move_after

test-unit-cmd-ferr-other-ring: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd)
	@$(call run_cov,$(BUILD)/unit/cmd/obj) unit-cmd-ferr-other-ring $(BUILD)/logs/unit-cmd-ferr-other-ring.log \
	  $(call expect,unit-cmd-ferr-other-ring) $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 \
	  +only=ferr_other_ring

# A failed JOB whose error falls due in the cycle that a held error is
# logged, both build sizes (a known issue)
test-unit-cmd-ferr-log-meet: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd)
	@$(call run_cov,$(BUILD)/unit/cmd/obj) unit-cmd-ferr-log-meet $(BUILD)/logs/unit-cmd-ferr-log-meet.log \
	  $(call expect,unit-cmd-ferr-log-meet) $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 \
	  +only=ferr_log_meet

test-unit-reduced-cmd-ferr-log-meet: $(BUILD)/unit-reduced/cmd/V$(UNIT_TOP_cmd)
	@$(call run_cov,$(BUILD)/unit-reduced/cmd/obj) unit-reduced-cmd-ferr-log-meet \
	  $(BUILD)/logs/unit-reduced-cmd-ferr-log-meet.log $(call expect,unit-reduced-cmd-ferr-log-meet) \
	  $(BUILD)/unit-reduced/cmd/V$(UNIT_TOP_cmd) +verilator+seed+2 +only=ferr_log_meet

# The random fetch errors over more seeds and longer runs, both build sizes
# (outside CI)
CMD_FERR_SEEDS ?= $(shell seq 1 20)
CMD_FERR_LOGS  := $(BUILD)/logs/cmd-ferr

sweep-cmd-ferr: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) $(BUILD)/unit-reduced/cmd/V$(UNIT_TOP_cmd)
	@mkdir -p $(CMD_FERR_LOGS)
	@failed=0; for dir in unit unit-reduced; do for s in $(CMD_FERR_SEEDS); do \
	  $(RUN) $$dir-cmd-ferr-$$s $(CMD_FERR_LOGS)/$$dir-$$s.log pass \
	    $(BUILD)/$$dir/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 +ferr_sweep +ferr_seed=$$s \
	    +verilator+coverage+file+$(abspath $(CMD_FERR_LOGS))/$$dir-$$s.dat \
	    || failed=$$((failed + 1)); \
	done; done; echo "sweep-cmd-ferr: $$failed runs failed"; [ $$failed -eq 0 ]

# Random ring moves of the command unit over more seeds than make test runs,
# then rounds of a drop and a load in one cycle and of a reset over stale
# commands, both build sizes (outside CI)
CMD_MOVES_SEEDS ?= $(shell seq 1 100)
CMD_MOVES_LOGS  := $(BUILD)/logs/cmd-moves

sweep-cmd-moves: $(BUILD)/unit/cmd/V$(UNIT_TOP_cmd) $(BUILD)/unit-reduced/cmd/V$(UNIT_TOP_cmd)
	@mkdir -p $(CMD_MOVES_LOGS)
	@failed=0; for dir in unit unit-reduced; do for s in $(CMD_MOVES_SEEDS); do \
	  $(RUN) $$dir-cmd-moves-$$s $(CMD_MOVES_LOGS)/$$dir-$$s.log pass \
	    $(BUILD)/$$dir/cmd/V$(UNIT_TOP_cmd) +verilator+seed+1 +moves_only +moves_seed=$$s \
	    +verilator+coverage+file+$(abspath $(CMD_MOVES_LOGS))/$$dir-$$s.dat \
	    || failed=$$((failed + 1)); \
	done; done; echo "sweep-cmd-moves: $$failed runs failed"; [ $$failed -eq 0 ]

# Both build sizes' rows are written together
REQUANT_CASE      := $(BUILD)/unit/requant-cases
UNIT_DEPS_requant := $(REQUANT_CASE)/rows_32.hex
UNIT_ARGS_requant := +case=$(REQUANT_CASE)

$(REQUANT_CASE)/rows_32.hex: dv/unit/ppa/gen_requant_vectors.py dv/model/cprmodel/formats.py
	$(PYTHON) dv/unit/ppa/gen_requant_vectors.py --out $(REQUANT_CASE)

define unit_rules
$(BUILD)/unit/$(1)/V$(UNIT_TOP_$(1)): $$(wildcard rtl/*/*.sv $$(dir $(UNIT_F_$(1)))*) $(UNIT_F_$(1))
	@mkdir -p $$(@D)
	$$(call vl_unit,$$(@D),$(UNIT_TOP_$(1)),-f $(UNIT_F_$(1)) $(UNIT_EXTRA_$(1)))

test-unit-$(1): $(BUILD)/unit/$(1)/V$(UNIT_TOP_$(1)) $(UNIT_DEPS_$(1))
	@$(call run_cov,$(BUILD)/unit/$(1)/obj) unit-$(1) $(BUILD)/logs/unit-$(1).log $$(call expect,unit-$(1)) \
	  $(BUILD)/unit/$(1)/V$(UNIT_TOP_$(1)) +verilator+seed+1 $(UNIT_ARGS_$(1))
endef
$(foreach u,$(UNITS),$(eval $(call unit_rules,$(u))))

# Reduced builds of the units whose logic changes with the build size
UNITS_RED   := gbuf dma cmd cmddec acc tmu requant lut red

define unit_red_rules
$(BUILD)/unit-reduced/$(1)/V$(UNIT_TOP_$(1)): $$(wildcard rtl/*/*.sv $$(dir $(UNIT_F_$(1)))*) $(UNIT_F_$(1))
	@mkdir -p $$(@D)
	$$(call vl_unit,$$(@D),$(UNIT_TOP_$(1)),+define+CPR_REDUCED -f $(UNIT_F_$(1)) $(UNIT_EXTRA_$(1)))

test-unit-reduced-$(1): $(BUILD)/unit-reduced/$(1)/V$(UNIT_TOP_$(1)) $(UNIT_DEPS_$(1))
	@$(call run_cov,$(BUILD)/unit-reduced/$(1)/obj) unit-reduced-$(1) $(BUILD)/logs/unit-reduced-$(1).log $$(call expect,unit-reduced-$(1)) \
	  $(BUILD)/unit-reduced/$(1)/V$(UNIT_TOP_$(1)) +verilator+seed+2 $(UNIT_ARGS_$(1))
endef
$(foreach u,$(UNITS_RED),$(eval $(call unit_red_rules,$(u))))

# The tensor unit's testbench includes rows written by the model
$(BUILD)/unit/tmu/V$(UNIT_TOP_tmu) $(BUILD)/unit-reduced/tmu/V$(UNIT_TOP_tmu): \
  dv/tests/cases/tmu_fp8_rows/tmu_fp8_rows.svh

# The core cases each name their build and plusargs in their tb.args
test-unit-core:
	@KNOWN_FAIL="$(KNOWN_FAIL)" VL_JOBS=$(NPROC) COV_FLAGS="$(COV_FLAGS)" COV_DAT_DIR=$(COV_DAT_DIR) \
	  dv/unit/core/run_core.sh $(abspath $(BUILD))/unit/core

# The function-stage cases run two cores on one table engine
test-unit-func:
	@KNOWN_FAIL="$(KNOWN_FAIL)" VL_JOBS=$(NPROC) COV_FLAGS="$(COV_FLAGS)" COV_DAT_DIR=$(COV_DAT_DIR) \
	  dv/unit/func/run_func.sh $(abspath $(BUILD))/unit/func

# POST commands on a core, in a testbench of their own
test-unit-ppacore:
	@KNOWN_FAIL="$(KNOWN_FAIL)" VL_JOBS=$(NPROC) COV_FLAGS="$(COV_FLAGS)" COV_DAT_DIR=$(COV_DAT_DIR) \
	  dv/unit/ppa/run_ppa_core.sh $(abspath $(BUILD))/unit/ppacore

test-units: $(foreach u,$(UNITS),test-unit-$(u)) $(foreach u,$(UNITS_RED),test-unit-reduced-$(u)) \
            test-unit-cmd-ferr-twice test-unit-cmd-ferr-reenable test-unit-cmd-ferr-reenable-again \
            test-unit-cmd-ferr-move-after test-unit-cmd-ferr-other-ring \
            test-unit-cmd-ferr-reenable-first test-unit-cmd-ferr-log-meet test-unit-reduced-cmd-ferr-log-meet \
            test-unit-core test-unit-func test-unit-ppacore

# ----------------------------------------------------------------------------
# Top level
# ----------------------------------------------------------------------------
CASES_DIR   := dv/tests/cases
TMU_CASES   := tmu_heads tmu_concat tmu_zero_fill tmu_k_append tmu_v_append tmu_decode \
               tmu_malformed tmu_append_repeat tmu_abort tmu_edges tmu_rand_s1 tmu_rand_s2 \
               tmu_rand_s3 tmu_rand_s4 tmu_copy_all_codes
SB_CASES    := sb_chain sb_war sb_waw sb_tmu sb_decode
ABORT_CASES := abort_dma_slverr abort_dma_decerr abort_store_bresp abort_host_dma abort_host_store \
               abort_host_core0 abort_host_core1 abort_host_tmu abort_fetch_ring1 \
               abort_malf_reduce abort_malf_post abort_malf_tmatmul abort_malf_busy \
               abort_log_overflow cnt_cores cnt_tmu
ABORT_CASES += abort_fetch_started abort_fetch_queued
RESET_MODES := mm_i8i8_in1stat--reset_idle mm_i8i8_in1stat--reset_mid_doorbell \
               mm_i8i8_in1stat--quiesce_idle mm_i8i4_in0stat--quiesce_reset_doorbell
TOP_CASES   := mm_i8i8_in1stat mm_i8i8_in0stat mm_i8i4_in1stat mm_i8i4_in0stat \
               mm_fi32_out mm_partial mm_m1 mm_k1 mm_k32 mm_unaligned mm_corner \
               rand_s1 rand_s2 rand_s3 rand_s4 err_malformed err_axi_then_clean store_order \
               sync_pair sync_apb sync_peer_reset sync_abort sync_ring_rule \
               $(TMU_CASES) $(SB_CASES) $(ABORT_CASES)
TOP_CASES   += sync_peer_reset_mid
INTERLEAVE_MODES := mm_unaligned--interleave rand_s2--interleave store_order--interleave \
                    err_axi_then_clean--interleave abort_dma_slverr--interleave

# Reads of several IDs open at once, two of them with an error response
# inside a burst
ILEAVE_CASES := ileave_rows ileave_err_slverr ileave_err_decerr
TOP_CASES   += $(ILEAVE_CASES)
INTERLEAVE_MODES += $(addsuffix --interleave,$(ILEAVE_CASES))
TOP_MODES   := mm_i8i8_in1stat--reset_mid mm_i8i4_in0stat--quiesce_reset \
               mm_partial--random_init rand_s1--backpressure rand_s2--backpressure \
               rand_s3--backpressure store_order--backpressure \
               err_axi_then_clean--backpressure mm_i8i8_in1stat--regs \
               tmu_decode--backpressure tmu_rand_s3--backpressure tmu_abort--backpressure \
               tmu_heads--reset_mid tmu_rand_s4--quiesce $(addsuffix --backpressure,$(SB_CASES)) \
               sync_pair--reset_mid sync_pair--quiesce_reset sync_abort--backpressure \
               sync_ring_rule--backpressure $(addsuffix --backpressure,$(ABORT_CASES)) \
               $(RESET_MODES)
TOP_MODES   += $(INTERLEAVE_MODES)

# One-cycle resets in mid-traffic (section 9), a DMA case and a sync case
# with the NPU's signal waiting for the peer
SHORT_RESET_MODES := rand_s1--reset_short sync_pair--reset_short
TOP_MODES   += $(SHORT_RESET_MODES)

# Modes of the reduced build: the register test and the one-cycle resets
RED_MODES   := reduced_mm--regs reduced_mm--reset_short
RED_CASES   := reduced_mm reduced_mm_in0stat tmu_reduced_heads tmu_reduced_concat \
               tmu_reduced_zero_fill tmu_reduced_k_append tmu_reduced_v_append \
               tmu_reduced_decode tmu_reduced_rand tmu_reduced_copy_all_codes

# Inits, batched segments, post-processing stages and POST
PP_CASES    := pp_causal_first pp_causal_masked_row pp_causal_diagonal init_preload \
               init_extreme seg_qkv seg_two pp_rotary pp_bias pp_scale pp_combine \
               pp_fi32_out post_mx8 post_fi32 post_large post_inplace post_extreme \
               pp_rand_s1 pp_rand_s2 pp_rand_s3 pp_rand_s4 pp_err_malformed pp_err_function \
               init_rand_s1 seg_rand_s1 pp_two_cores pp_causal_large
PP_MODES    := pp_causal_diagonal--backpressure seg_qkv--backpressure \
               init_preload--backpressure post_large--backpressure post_fi32--backpressure \
               pp_rotary--backpressure pp_combine--backpressure pp_rand_s1--backpressure \
               pp_rand_s3--backpressure init_rand_s1--backpressure seg_rand_s1--backpressure \
               pp_two_cores--backpressure
TOP_CASES   += $(PP_CASES)
TOP_MODES   += $(PP_MODES)
RED_CASES   += pp_reduced init_reduced

# Cases of the lists above that fail on the current design, in both simulators
# or in the second one only, see doc/known_issues.rst
PP_XFAIL      :=
PP_XFAIL_SIM2 := $(PP_XFAIL)
pp_mode_case   = $(word 1,$(subst --, ,$(1)))
KNOWN_FAIL    += $(foreach c,$(filter $(PP_XFAIL),$(PP_CASES)),top-$(c)) \
                 $(foreach c,$(filter $(PP_XFAIL_SIM2),$(PP_CASES)),sim2-$(c)) \
                 $(foreach m,$(PP_MODES),$(if $(filter $(call pp_mode_case,$(m)),$(PP_XFAIL)),top-$(m))) \
                 $(foreach m,$(PP_MODES),$(if $(filter $(call pp_mode_case,$(m)),$(PP_XFAIL_SIM2)),sim2-$(m))) \
                 $(foreach c,$(filter $(PP_XFAIL),pp_reduced init_reduced),reduced-$(c)) \
                 $(foreach c,$(filter $(PP_XFAIL_SIM2),pp_reduced init_reduced),sim2-reduced-$(c))

# Simulator builds of the top level, named here so that the includes below
# can depend on them
TOP_BIN      := $(BUILD)/top/Vtb_top
TOP_RED_BIN  := $(BUILD)/top-reduced/Vtb_top
TOP_FAST_BIN := $(BUILD)/top-fast/Vtb_top

# Case lists of the table engine, the reduction unit, the decoder layer and
# the performance runs, one make include each
include $(sort $(wildcard dv/tests/mk/*.mk))

SIM2_CASES  := $(TOP_CASES)
SIM2_RED    := $(RED_CASES)
SIM2_MODES  := mm_i8i8_in1stat--reset_mid mm_i8i4_in0stat--quiesce_reset \
               rand_s1--backpressure store_order--backpressure mm_i8i8_in1stat--regs \
               sync_pair--reset_mid sync_pair--quiesce_reset tmu_rand_s3--backpressure \
               $(RESET_MODES) abort_dma_decerr--backpressure abort_store_bresp--backpressure \
               cnt_cores--backpressure cnt_tmu--backpressure $(PP_MODES)
SIM2_MODES  += $(INTERLEAVE_MODES)
SIM2_MODES  += $(SHORT_RESET_MODES)
SIM2_RED_MODES := $(RED_MODES)
SIM2_MODES  += $(BOTH_CORES_MODES)
SIM2_MODES  += $(FP_SIM2_MODES)
SIM2_RANDOM := mm_partial tmu_rand_s3


$(TOP_BIN): $(wildcard rtl/*/*.sv dv/tb/*) $(RTL_F) $(TB_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TB_FLAGS) -f $(TB_F) --top-module tb_top -Mdir $(@D)/obj -o ../Vtb_top \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(TOP_RED_BIN): $(wildcard rtl/*/*.sv dv/tb/*) $(RTL_RED_F) $(TB_RED_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TB_FLAGS) -f $(TB_RED_F) --top-module tb_top -Mdir $(@D)/obj -o ../Vtb_top \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(TOP_FAST_BIN): $(wildcard rtl/*/*.sv dv/tb/*) $(RTL_F) $(TB_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_FAST_FLAGS) -f $(TB_F) --top-module tb_top -Mdir $(@D)/obj -o ../Vtb_top \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

top-case-%: $(TOP_BIN)
	@$(call run_cov,$(BUILD)/top/obj) top-$* $(BUILD)/logs/top-$*.log $(call expect,top-$*) \
	  $(TOP_BIN) +case=$(CASES_DIR)/$* +mode=normal +verilator+seed+1

top-mode-%: $(TOP_BIN)
	@$(call run_cov,$(BUILD)/top/obj) top-$* $(BUILD)/logs/top-mode-$*.log $(call expect,top-$*) \
	  $(TOP_BIN) +case=$(CASES_DIR)/$(word 1,$(subst --, ,$*)) +mode=$(word 2,$(subst --, ,$*)) \
	  +verilator+seed+7 +verilator+rand+reset+2

red-case-%: $(TOP_RED_BIN)
	@$(call run_cov,$(BUILD)/top-reduced/obj) reduced-$* $(BUILD)/logs/reduced-$*.log $(call expect,reduced-$*) \
	  $(TOP_RED_BIN) +case=$(CASES_DIR)/$* +mode=normal +verilator+seed+1

red-mode-%: $(TOP_RED_BIN)
	@$(call run_cov,$(BUILD)/top-reduced/obj) reduced-$* $(BUILD)/logs/reduced-mode-$*.log $(call expect,reduced-$*) \
	  $(TOP_RED_BIN) +case=$(CASES_DIR)/$(word 1,$(subst --, ,$*)) +mode=$(word 2,$(subst --, ,$*)) \
	  +verilator+seed+7 +verilator+rand+reset+2

sim2-case-%:
	@mkdir -p $(SIM2_CACHE)
	@$(RUN) sim2-$* $(BUILD)/logs/sim2-$*.log $(call expect,sim2-$*) \
	  $(call sim2_run,$(TB_F),tb_top,1,+case=$(CASES_DIR)/$* +mode=normal)

sim2-red-%:
	@mkdir -p $(SIM2_CACHE)
	@$(RUN) sim2-reduced-$* $(BUILD)/logs/sim2-reduced-$*.log $(call expect,sim2-reduced-$*) \
	  $(call sim2_run,$(TB_RED_F),tb_top,1,+case=$(CASES_DIR)/$* +mode=normal)

test-top: $(addprefix top-case-,$(TOP_CASES)) $(addprefix top-mode-,$(TOP_MODES))
test-reduced: $(addprefix red-case-,$(RED_CASES)) $(addprefix red-mode-,$(RED_MODES))
sim2-mode-%:
	@mkdir -p $(SIM2_CACHE)
	@$(RUN) sim2-$* $(BUILD)/logs/sim2-mode-$*.log $(call expect,sim2-$*) \
	  $(call sim2_run,$(TB_F),tb_top,7,+case=$(CASES_DIR)/$(word 1,$(subst --, ,$*)) \
	  +mode=$(word 2,$(subst --, ,$*)))

sim2-red-mode-%:
	@mkdir -p $(SIM2_CACHE)
	@$(RUN) sim2-reduced-$* $(BUILD)/logs/sim2-reduced-mode-$*.log $(call expect,sim2-reduced-$*) \
	  $(call sim2_run,$(TB_RED_F),tb_top,7,+case=$(CASES_DIR)/$(word 1,$(subst --, ,$*)) \
	  +mode=$(word 2,$(subst --, ,$*)))

sim2-random-%:
	@mkdir -p $(SIM2_CACHE)
	@$(RUN) sim2-random-$* $(BUILD)/logs/sim2-random-$*.log $(call expect,sim2-random-$*) \
	  $(call sim2_run_random,$(TB_F),tb_top,3,+case=$(CASES_DIR)/$* +mode=random_init)

test-top-sim2: $(addprefix sim2-case-,$(SIM2_CASES)) $(addprefix sim2-red-,$(SIM2_RED)) \
               $(addprefix sim2-mode-,$(SIM2_MODES)) $(addprefix sim2-red-mode-,$(SIM2_RED_MODES)) \
               $(addprefix sim2-random-,$(SIM2_RANDOM))

# ----------------------------------------------------------------------------
# Interleave sweep (outside CI)
# ----------------------------------------------------------------------------
# The interleaved read cases in the second simulator over more seeds and a
# higher chance of a switch between IDs, one summary line a run
SWEEP_SEEDS := 11 12 13 14
SWEEP_PCTS  := 50 90

.PHONY: interleave-sweep
interleave-sweep:
	@mkdir -p $(BUILD)/logs/sweep $(SIM2_CACHE)
	@for c in $(ILEAVE_CASES); do for s in $(SWEEP_SEEDS); do for p in $(SWEEP_PCTS); do \
	  log=$(BUILD)/logs/sweep/$$c-$$s-$$p.log; \
	  $(call sim2_run,$(TB_F),tb_top,$$s,+case=$(CASES_DIR)/$$c +mode=interleave \
	    +axi_interleave_pct=$$p) > $$log 2>&1; \
	  verdict=FAIL; grep -q '^PASS' $$log && verdict=PASS; \
	  printf '%s %-18s seed=%s pct=%s %s\n' $$verdict $$c $$s $$p \
	    "$$(sed -n 's/^NOTE interleave case=[a-z_]* //p' $$log)"; \
	done; done; done

# ----------------------------------------------------------------------------
# Simulator rate at full size
# ----------------------------------------------------------------------------
# Wall time of one top-level case in each simulator, against the cycles the
# testbench counts from doorbell to completion. The second simulator's time
# includes its compile step.
RATE_CASE   := mm_k32

define rate_line
cycles=$$(sed -n 's/^PASS .* cycles=\([0-9]*\).*/\1/p' $(2)); \
[ -n "$$cycles" ] || { echo "FAIL rate: no PASS line in $(2)"; exit 1; }; \
awk -v c=$$cycles -v t=$$(( $$(date +%s%N) - start )) \
  'BEGIN { printf "RATE $(1) case=$(RATE_CASE) cycles=%d seconds=%.2f cycles_per_second=%.0f\n", c, t / 1e9, c / (t / 1e9) }'
endef

.PHONY: rate
rate: $(TOP_BIN)
	@mkdir -p $(BUILD)/logs $(SIM2_CACHE)
	@start=$$(date +%s%N); \
	$(TOP_BIN) +case=$(CASES_DIR)/$(RATE_CASE) +mode=normal \
	  +verilator+coverage+file+$(BUILD)/logs/rate-verilator.dat > $(BUILD)/logs/rate-verilator.log 2>&1 || exit 1; \
	$(call rate_line,verilator,$(BUILD)/logs/rate-verilator.log)
	@start=$$(date +%s%N); \
	$(call sim2_run,$(TB_F),tb_top,1,+case=$(CASES_DIR)/$(RATE_CASE) +mode=normal) \
	  > $(BUILD)/logs/rate-sim2.log 2>&1 || exit 1; \
	$(call rate_line,second-simulator,$(BUILD)/logs/rate-sim2.log)

# ============================================================================
# Mutants: deliberate test bugs, applied to copies of the tree
# ============================================================================
include dv/mutants/mutants.mk

# The copies count no coverage, to keep their builds as fast as before
mutants mutants-equiv: export COVERAGE := 0

# ============================================================================
# Line and branch coverage
# ============================================================================
include dv/coverage/coverage.mk

# ============================================================================
# Formal proofs
# ============================================================================
include dv/formal/formal.mk

# ============================================================================
# Synthesis (outside CI)
# ============================================================================
.PHONY: synth synth-reduced synth-unit

synth:
	$(call synth_run,$(BUILD)/synth,$(RTL_F),cpr_npu)

synth-reduced:
	$(call synth_run,$(BUILD)/synth-reduced,$(RTL_RED_F),cpr_npu)

# One module alone from the full-size file list, with the settings of make
# synth: area per module in cells.rpt, worst paths in timing.rpt
synth-unit-%:
	$(call eq_synth,$(BUILD)/synth-unit/$*,$(RTL_F),$*,)
	@cat $(BUILD)/synth-unit/$*/summary.rpt

include syn/equivalence.mk
include syn/pnr/pnr.mk
include dv/gls/gls.mk

# ============================================================================
# Housekeeping
# ============================================================================
clean:
	rm -rf $(BUILD)

FORCE:
