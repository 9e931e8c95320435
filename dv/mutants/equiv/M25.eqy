# ============================================================================
# M25.eqy  DMA ports equal with and without M25, tag masked by valid
# ============================================================================
# run_equiv.py puts the DMA files of the unmodified source in place of
# @GOLD_FILES@, those of the mutated copy in place of @GATE_FILES@, and this
# folder in place of @EQUIV@.

[gold]
plugin -i slang
read_slang --ignore-assertions --top dma_ports @GOLD_FILES@ @EQUIV@/dma_ports.sv
prep -flatten -top dma_ports
memory_map

[gate]
plugin -i slang
read_slang --ignore-assertions --top dma_ports @GATE_FILES@ @EQUIV@/dma_ports.sv
prep -flatten -top dma_ports
memory_map

# The completion slot and the completion event register differ between the
# two designs when no slot completes, so they are left unmatched and proven
# inside the partition of the masked port, whose bits are kept together.
[match *]
gold-nomatch u_dma.u_track.cmp_slot
gold-nomatch u_dma.u_track.cmp_any
gold-nomatch u_dma.u_track.o_complete
gold-nomatch u_dma.o_complete
gold-nomatch complete

[collect *]
bind o_complete

[strategy sat]
use sat
depth 5
