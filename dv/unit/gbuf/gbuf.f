rtl/pkg/cpr_pkg.sv
rtl/common/cpr_fifo.sv
rtl/common/cpr_ram_sp.sv
rtl/common/cpr_ram_1r1w.sv
rtl/mem/cpr_gbuf_age.sv
rtl/mem/cpr_gbuf_arb.sv
rtl/mem/cpr_gbuf_bank.sv
rtl/mem/cpr_gbuf.sv
dv/macro/fakeram7_256x256.sv
dv/macro/fakeregfile_32x46.sv
dv/unit/gbuf/tb_gbuf.sv
