// ============================================================================
// gls.f  Testbench around the reduced gate netlist
// ============================================================================
+define+CPR_REDUCED
+incdir+dv/tb
rtl/pkg/cpr_pkg.sv
dv/macro/fakeram7_256x256.sv
dv/macro/fakeregfile_32x46.sv
dv/tb/cpr_axi_mem.sv
dv/tb/cpr_apb_master.sv
dv/tb/cpr_sync_peer.sv
dv/tb/tb_top.sv
dv/gls/gls_ctrl_check.sv
