# ============================================================================
# model.mk  Murphi protocol models of cpr_cmd
# ============================================================================
#
# make -f model/model.mk model           every configuration of both models
# make -f model/model.mk model-mutants   planted bugs, each must be caught
#
# Configurations and mutants are sed edits of a copy in the build folder.

MODEL_DIR       ?= model
BUILD_DIR       ?= $(if $(BUILD),$(BUILD),build)
MODEL_BUILD_DIR ?= $(BUILD_DIR)/model
RUMUR           ?= rumur
MODEL_CC        ?= cc
MODEL_CFLAGS    ?= -O2 -mcx16
MODEL_TIMEOUT   ?= 300

# ============================================================================
# Runner
# ============================================================================

# One configuration: copy and edit, generate, compile, run, judge, report.
# Arguments: name, model file, sed edits, deadlock detection, and "pass" or
# the text that the expected failure prints.
define model_run
name='$(1)'; src='$(2)'; edit='$(3)'; mode='$(4)'; expect='$(5)'; \
dir='$(MODEL_BUILD_DIR)'; \
sed -e "$$edit" "$(MODEL_DIR)/$$src" > "$$dir/$$name.m" || exit 1; \
if [ -n "$$edit" ] && cmp -s "$(MODEL_DIR)/$$src" "$$dir/$$name.m"; then \
  echo "$$name: edit did not apply"; exit 1; fi; \
$(RUMUR) --quiet --colour off --deadlock-detection $$mode \
  --output "$$dir/$$name.c" "$$dir/$$name.m" || exit 1; \
$(MODEL_CC) $(MODEL_CFLAGS) -o "$$dir/$$name" "$$dir/$$name.c" -lpthread || exit 1; \
start=$$(date +%s.%N); \
timeout $(MODEL_TIMEOUT) "$$dir/$$name" > "$$dir/$$name.log" 2>&1; rc=$$?; \
wall=$$(echo "$$(date +%s.%N) - $$start" | bc); \
states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, [0-9]* rules fired.*/\1/p' "$$dir/$$name.log"); \
if [ $$rc -eq 124 ]; then \
  echo "$$name: ran past $(MODEL_TIMEOUT) s"; exit 1; \
elif [ "$$expect" = pass ]; then \
  if [ $$rc -ne 0 ] || ! grep -q 'No error found' "$$dir/$$name.log" || [ -z "$$states" ]; then \
    echo "$$name: FAIL, see $$dir/$$name.log"; exit 1; fi; \
  result=pass; \
else \
  if [ $$rc -eq 0 ] || ! grep -qF "$$expect" "$$dir/$$name.log"; then \
    echo "$$name: expected failure ($$expect) not found, see $$dir/$$name.log"; exit 1; fi; \
  result=caught; \
fi; \
printf '%-28s %-7s %10s states %8.1f s\n' "$$name" "$$result" "$${states:-?}" "$$wall"
endef

# ============================================================================
# Targets
# ============================================================================

.PHONY: model model-mutants model-tools

model-tools:
	@which $(RUMUR) > /dev/null || { echo "model: rumur not found"; exit 1; }
	@which bc > /dev/null || { echo "model: bc not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD_DIR)

# The cmd_issue_live runs prove the liveness property at two tags, where it
# fits the time limit. sync_cross is the two-ring cross deadlock and must fail,
# as must sync_signal_cross, whose jobs that only signal ignore the designated
# ring.
MODEL_ABORTS       := s/ABORTS         : false;/ABORTS         : true;/
MODEL_LIVE         := s/CHECK_LIVENESS : false;/CHECK_LIVENESS : true;/;s/NUM_TAGS       : 3;/NUM_TAGS       : 2;/
MODEL_SIGNAL_ONLY  := s/SIGNAL_ONLY     : false;/SIGNAL_ONLY     : true;/
MODEL_SIGNAL_CROSS := s/SIGNAL_RING     : true;/SIGNAL_RING     : false;/

model: model-tools
	@printf '%-28s %-7s %17s %10s\n' configuration result "states explored" "run time"
	@$(call model_run,cmd_issue,cmd_issue.m,,stuck,pass)
	@$(call model_run,cmd_issue_abort,cmd_issue.m,$(MODEL_ABORTS),stuck,pass)
	@$(call model_run,cmd_issue_live,cmd_issue.m,$(MODEL_LIVE),stuck,pass)
	@$(call model_run,cmd_issue_live_abort,cmd_issue.m,$(MODEL_LIVE);$(MODEL_ABORTS),stuck,pass)
	@$(call model_run,sync,sync.m,,off,pass)
	@$(call model_run,sync_bypass,sync.m,s/WAIT_BYPASS     : false;/WAIT_BYPASS     : true;/,off,pass)
	@$(call model_run,sync_faults,sync.m,s/FAULTS          : false;/FAULTS          : true;/,off,pass)
	@$(call model_run,sync_cross,sync.m,s/DESIGNATED_RING : true;/DESIGNATED_RING : false;/,off,"every job ends" violated)
	@$(call model_run,sync_signal_only,sync.m,$(MODEL_SIGNAL_ONLY),off,pass)
	@$(call model_run,sync_signal_cross,sync.m,$(MODEL_SIGNAL_ONLY);$(MODEL_SIGNAL_CROSS),off,"every job ends" violated)

# Mutant edits
EDIT_FENCE_AT_RELEASE       := s/dec.kind = FENCE & !tags_in_use()/dec.kind = FENCE \& !exists u : tag_t do holds(u) endexists/
EDIT_NO_WAR_CHECK           := s/^\( *\)| exists t : tag_t do reader\[r\]\[t\] endexists))/\1))/
EDIT_CHECK_AFTER_ALLOCATION := s/(c.wr\[r\] & (writer_valid\[r\]$$/(c.wr[r] \& (writer_valid[r] | c.rd[r]/
EDIT_FLUSH_KEEPS_REGIONS    := $(MODEL_ABORTS);/^        release_regions(t);/d
EDIT_DRAIN_ENDS_EARLY       := $(MODEL_ABORTS);s/job_state = DRAINING & !tags_in_use()/job_state = DRAINING/
EDIT_LOSSY_COUNTER          := s/if inc\[n\]\[id\] & !dec\[n\]\[id\] then/if inc[n][id] then/
EDIT_SIGNAL_BEFORE_WORK     := s/if !npu\[n\].work_busy & npu\[n\].oq_count < OQ_DEPTH then/if npu[n].oq_count < OQ_DEPTH then/
EDIT_ACK_IN_RESET           := s/FAULTS          : false;/FAULTS          : true;/;s/& !npu\[peer(n)\].in_reset then/then/
EDIT_ABORT_WAITS_QUEUE      := s/FAULTS          : false;/FAULTS          : true;/;s/(npu\[n\].aborting$$/(npu[n].aborting \& npu[n].oq_count = 0/

model-mutants: model-tools
	@printf '%-28s %-7s %17s %10s\n' mutant result "states explored" "run time"
	@$(call model_run,mut_fence_at_release,cmd_issue.m,$(EDIT_FENCE_AT_RELEASE),stuck,before a FENCE completed)
	@$(call model_run,mut_no_war_check,cmd_issue.m,$(EDIT_NO_WAR_CHECK),stuck,"ownership" failed)
	@$(call model_run,mut_check_after_allocation,cmd_issue.m,$(EDIT_CHECK_AFTER_ALLOCATION),stuck,deadlock)
	@$(call model_run,mut_flush_keeps_regions,cmd_issue.m,$(EDIT_FLUSH_KEEPS_REGIONS),stuck,freed tag still)
	@$(call model_run,mut_drain_ends_early,cmd_issue.m,$(EDIT_DRAIN_ENDS_EARLY),stuck,scoreboard not empty at job end)
	@$(call model_run,mut_lossy_counter,sync.m,$(EDIT_LOSSY_COUNTER),off,"counter equals signals received and not consumed" failed)
	@$(call model_run,mut_signal_before_work,sync.m,$(EDIT_SIGNAL_BEFORE_WORK),off,before the work ahead of its signal)
	@$(call model_run,mut_ack_in_reset,sync.m,$(EDIT_ACK_IN_RESET),off,signal accepted in reset)
	@$(call model_run,mut_abort_waits_queue,sync.m,$(EDIT_ABORT_WAITS_QUEUE),off,"every job ends" violated)
