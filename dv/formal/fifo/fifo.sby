# ============================================================================
# fifo.sby  Flop FIFO proof at four depths
# ============================================================================
[tasks]
depth2
depth3
depth4
depth8

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -G DEPTH=2 --top fv_fifo fv_fifo.sv cpr_fifo.sv
depth3: read_slang -G DEPTH=3 --top fv_fifo fv_fifo.sv cpr_fifo.sv
depth4: read_slang -G DEPTH=4 --top fv_fifo fv_fifo.sv cpr_fifo.sv
depth8: read_slang -G DEPTH=8 --top fv_fifo fv_fifo.sv cpr_fifo.sv
prep -top fv_fifo

[files]
fv_fifo.sv
../../../rtl/common/cpr_fifo.sv
