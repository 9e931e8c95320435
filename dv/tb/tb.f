+incdir+dv/tb
-f rtl/cpr_npu.f
dv/macro/fakeram7_256x256.sv
dv/macro/fakeregfile_32x46.sv
dv/tb/cpr_axi_mem.sv
dv/tb/cpr_apb_master.sv
dv/tb/cpr_sync_peer.sv
dv/tb/tb_top.sv
