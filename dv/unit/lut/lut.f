// ============================================================================
// lut.f  Table engine testbench file list
// ============================================================================
rtl/pkg/cpr_pkg.sv
rtl/pkg/cpr_cmd_pkg.sv
rtl/pkg/cpr_core_pkg.sv
rtl/core/cpr_ppa_pkg.sv
rtl/lut/cpr_lut_pkg.sv
rtl/lut/cpr_lut_table.sv
rtl/lut/cpr_lut_round.sv
rtl/lut/cpr_lut_lane.sv
rtl/lut/cpr_lut.sv
dv/unit/lut/tb_lut.sv
