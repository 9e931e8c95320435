// ============================================================================
// requant.f  PPA requantizer testbench file list
// ============================================================================
rtl/pkg/cpr_pkg.sv
rtl/pkg/cpr_cmd_pkg.sv
rtl/pkg/cpr_core_pkg.sv
rtl/core/cpr_ppa_requant.sv
dv/unit/ppa/tb_ppa_requant.sv
