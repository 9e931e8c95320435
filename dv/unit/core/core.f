rtl/pkg/cpr_pkg.sv
rtl/pkg/cpr_cmd_pkg.sv
rtl/pkg/cpr_core_pkg.sv
rtl/core/cpr_mpa_pkg.sv
rtl/core/cpr_ppa_pkg.sv
rtl/red/cpr_red_pkg.sv
rtl/lut/cpr_lut_pkg.sv
rtl/common/cpr_fifo.sv
rtl/common/cpr_ram_1r1w.sv
rtl/common/cpr_fp8_top.sv
rtl/common/cpr_fp8_round.sv
dv/macro/fakeregfile_32x46.sv
rtl/core/cpr_mpa_seq.sv
rtl/core/cpr_mpa_fetch.sv
rtl/core/cpr_mpa_stat.sv
rtl/core/cpr_mpa_stream.sv
rtl/core/cpr_mpa_issue.sv
rtl/core/cpr_mpa_lane.sv
rtl/core/cpr_mpa_array.sv
rtl/core/cpr_mpa.sv
rtl/core/cpr_acc_lane.sv
rtl/core/cpr_acc_load.sv
rtl/core/cpr_acc_port.sv
rtl/core/cpr_acc.sv
rtl/core/cpr_ppa_wrq.sv
rtl/core/cpr_ppa_requant.sv
rtl/core/cpr_ppa_stream.sv
rtl/core/cpr_ppa.sv
rtl/core/cpr_ppa_walk.sv
rtl/core/cpr_ppa_fetch.sv
rtl/core/cpr_ppa_fi32_add.sv
rtl/core/cpr_ppa_fi32_mul.sv
rtl/core/cpr_ppa_fi32_round.sv
rtl/core/cpr_ppa_in.sv
rtl/core/cpr_ppa_lane.sv
rtl/core/cpr_ppa_pipe.sv
rtl/red/cpr_red_word.sv
rtl/red/cpr_red_ctx.sv
rtl/red/cpr_red.sv
rtl/core/cpr_ppa_func.sv
rtl/core/cpr_ppa_tload.sv
rtl/core/cpr_core.sv
dv/unit/core/tb_core.sv
