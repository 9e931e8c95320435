rtl/pkg/cpr_pkg.sv
rtl/pkg/cpr_cmd_pkg.sv
rtl/ctrl/cpr_csr.sv
dv/unit/csr/tb_csr.sv
