# ============================================================================
# gbuf.sby  gbuf arbitration and return proof, reduced build
# ============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D CPR_REDUCED --top fv_gbuf cpr_pkg.sv cpr_fifo.sv cpr_gbuf_age.sv cpr_gbuf_arb.sv fv_gbuf_bank.sv cpr_gbuf.sv fv_gbuf.sv
prep -top fv_gbuf

[files]
fv_gbuf.sv
fv_gbuf_bank.sv
../../../rtl/pkg/cpr_pkg.sv
../../../rtl/common/cpr_fifo.sv
../../../rtl/mem/cpr_gbuf_age.sv
../../../rtl/mem/cpr_gbuf_arb.sv
../../../rtl/mem/cpr_gbuf.sv
