rtl/pkg/cpr_pkg.sv
rtl/pkg/cpr_cmd_pkg.sv
rtl/mem/cpr_dma_pkg.sv
rtl/common/cpr_fifo.sv
rtl/mem/cpr_dma_rows.sv
rtl/mem/cpr_dma_split.sv
rtl/mem/cpr_dma_fetch.sv
rtl/mem/cpr_dma_rd.sv
rtl/mem/cpr_dma_gbwr.sv
rtl/mem/cpr_dma_wr.sv
rtl/mem/cpr_dma_st.sv
rtl/mem/cpr_dma_track.sv
rtl/mem/cpr_dma.sv
