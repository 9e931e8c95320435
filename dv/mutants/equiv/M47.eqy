# ============================================================================
# M47.eqy  PPA write queue ports equal with and without M47
# ============================================================================
# run_equiv.py puts the PPA files of the unmodified source in place of
# @GOLD_FILES@, those of the mutated copy in place of @GATE_FILES@, and this
# folder in place of @EQUIV@. The queue is checked at the parameters of the
# full build (DEPTH 32, PUSH 2).

[gold]
plugin -i slang
read_slang --ignore-assertions --top cpr_ppa_wrq @GOLD_FILES@ @EQUIV@/../../macro/fakeregfile_32x46.sv
prep -flatten -top cpr_ppa_wrq
memory_map

[gate]
plugin -i slang
read_slang --ignore-assertions --top cpr_ppa_wrq @GATE_FILES@ @EQUIV@/../../macro/fakeregfile_32x46.sv
prep -flatten -top cpr_ppa_wrq
memory_map

# The read enable and the read data of a bank that is not read differ between
# the two designs, and that data is never selected. Both are left unmatched,
# and the data is proven inside the partition of the output buffer.
[match *]
gold-nomatch /.*(rdata.*|ren_in|\.i_re|row_re)/

[strategy sat]
use sat
depth 5
