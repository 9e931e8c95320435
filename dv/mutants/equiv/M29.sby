# ============================================================================
# M29.sby  Row walker active only while its command slot is live
# ============================================================================
# Proven on the unmodified source (@GOLD_FILES@), by k-induction with every
# DMA input free after one reset cycle.

[options]
mode prove
depth 3

[engines]
smtbmc

[script]
plugin -i slang
read_slang --ignore-assertions --top dma_rows_live @GOLD_FILES@ @EQUIV@/dma_rows_live.sv
read_verilog -formal @EQUIV@/dma_rows_live_top.v
hierarchy -top dma_rows_live_top
proc
flatten
setundef -undriven -anyseq
prep -top dma_rows_live_top
