# ============================================================================
# M12.sby  Issue stage ports equal with and without M12
# ============================================================================
# run_equiv.py puts the command-unit files of the unmodified source in place
# of @GOLD_FILES@, those of the mutated copy in place of @GATE_FILES@, and this
# folder in place of @EQUIV@.
#
# The two designs differ only in the reset value of job_ending_r. Every other
# flop is made a port, and so is job_ending_r gated by job_active_r (through
# m12_probe.sv), so the miter's assertion holds all of them equal, which
# makes it inductive at depth 1. Both designs start with every flop at zero,
# and the inputs, reset included, are free in every cycle. With yices the
# induction step ran for over 15 minutes without an answer.
#
# The depth is 2 so that the base case also checks the state after the first
# clock. At depth 1 a change that shows only in a register (M17) fails the
# induction step alone and gives UNKNOWN instead of a counterexample. The
# harness must report FAIL on the controls M13 and M17.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
read_slang --ignore-assertions --top cpr_cmd_issue @GOLD_FILES@ @EQUIV@/m12_probe.sv
hierarchy -top cpr_cmd_issue
proc
flatten
memory_map
async2sync
opt_clean
setundef -zero -init
expose -dff w:* w:job_ending_r %d
expose w:u_m12_probe.seen
rename cpr_cmd_issue gold
design -stash gold_design

read_slang --ignore-assertions --top cpr_cmd_issue @GATE_FILES@ @EQUIV@/m12_probe.sv
hierarchy -top cpr_cmd_issue
proc
flatten
memory_map
async2sync
opt_clean
setundef -zero -init
expose -dff w:* w:job_ending_r %d
expose w:u_m12_probe.seen
rename cpr_cmd_issue gate
design -stash gate_design

design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
