# ============================================================================
# cmd_sb.sby  Region scoreboard proof at full size
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_cmd_sb cpr_pkg.sv cpr_cmd_sb.sv fv_cmd_sb.sv
prep -top fv_cmd_sb
memory_map
opt -fast

[files]
fv_cmd_sb.sv
../../../rtl/pkg/cpr_pkg.sv
../../../rtl/ctrl/cpr_cmd_sb.sv
