rtl/common/cpr_ram_sp.sv
rtl/common/cpr_ram_1r1w.sv
dv/macro/fakeram7_256x256.sv
dv/macro/fakeregfile_32x46.sv
dv/unit/gbuf/tb_ram_case.sv
dv/unit/gbuf/tb_ram.sv
