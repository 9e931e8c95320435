// ============================================================================
// arith.f  PPA arithmetic testbench file list
// ============================================================================
rtl/pkg/cpr_pkg.sv
rtl/pkg/cpr_cmd_pkg.sv
rtl/pkg/cpr_core_pkg.sv
rtl/core/cpr_ppa_pkg.sv
rtl/core/cpr_ppa_fi32_round.sv
rtl/core/cpr_ppa_fi32_add.sv
rtl/core/cpr_ppa_fi32_mul.sv
dv/unit/ppa/tb_ppa_arith.sv
