# ============================================================================
# cmd_sync.sby  Sync counter and outbound queue proof
# ============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_cmd_sync cpr_pkg.sv cpr_cmd_pkg.sv cpr_fifo.sv cpr_cmd_sync.sv fv_cmd_sync.sv
prep -top fv_cmd_sync
memory_map
opt -fast

[files]
fv_cmd_sync.sv
../../../rtl/pkg/cpr_pkg.sv
../../../rtl/pkg/cpr_cmd_pkg.sv
../../../rtl/common/cpr_fifo.sv
../../../rtl/ctrl/cpr_cmd_sync.sv
