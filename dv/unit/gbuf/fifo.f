rtl/common/cpr_fifo.sv
dv/unit/gbuf/tb_fifo_case.sv
dv/unit/gbuf/tb_fifo.sv
