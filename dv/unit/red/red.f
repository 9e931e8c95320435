// ============================================================================
// red.f  Reduction channel testbench file list
// ============================================================================
rtl/pkg/cpr_pkg.sv
rtl/pkg/cpr_cmd_pkg.sv
rtl/pkg/cpr_core_pkg.sv
rtl/core/cpr_ppa_pkg.sv
rtl/red/cpr_red_pkg.sv
rtl/common/cpr_fifo.sv
rtl/common/cpr_ram_sp.sv
rtl/common/cpr_fp8_top.sv
rtl/common/cpr_fp8_round.sv
rtl/common/cpr_ram_1r1w.sv
rtl/mem/cpr_gbuf_age.sv
rtl/mem/cpr_gbuf_arb.sv
rtl/mem/cpr_gbuf_bank.sv
rtl/mem/cpr_gbuf.sv
rtl/core/cpr_ppa_fi32_add.sv
rtl/core/cpr_ppa_fi32_round.sv
rtl/red/cpr_red_word.sv
rtl/red/cpr_red_ctx.sv
rtl/red/cpr_red.sv
dv/macro/fakeram7_256x256.sv
dv/macro/fakeregfile_32x46.sv
dv/unit/red/tb_red.sv
