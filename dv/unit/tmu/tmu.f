rtl/pkg/cpr_pkg.sv
rtl/pkg/cpr_cmd_pkg.sv
rtl/tmu/cpr_tmu_pkg.sv
rtl/common/cpr_fifo.sv
rtl/common/cpr_ram_sp.sv
rtl/common/cpr_ram_1r1w.sv
rtl/mem/cpr_gbuf_age.sv
rtl/mem/cpr_gbuf_arb.sv
rtl/mem/cpr_gbuf_bank.sv
rtl/mem/cpr_gbuf.sv
rtl/tmu/cpr_tmu_seq.sv
rtl/tmu/cpr_tmu_rmw.sv
rtl/tmu/cpr_tmu.sv
dv/macro/fakeram7_256x256.sv
dv/macro/fakeregfile_32x46.sv
+incdir+dv/tests/cases/tmu_fp8_rows
dv/unit/tmu/tmu_ref_pkg.sv
dv/unit/tmu/tb_tmu.sv
