# Allocation-status intake at 4 T-CONTs, with an arbiter that may hold back the grant while the
# two-entry queue has room (the top level always grants it).
# prove: a write is requested exactly while an accepted record waits and the queue never
#   overflows, a tracked record is written once, after every record accepted before it, to its
#   slot and parity lane with its fields, drained is set exactly when no record of an earlier
#   frame waits, and only a failed CRC counts. Unbounded, by PDR.
# cover: a tracked record waits behind two others or is written straight away, and the queue is
#   full across a parity change.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS olv_pkg.sv olv_rpt.sv rpt_formal.sv --top rpt_formal
prep -top rpt_formal

[files]
../../../rtl/olv_pkg.sv
../../../rtl/olv_rpt.sv
rpt_formal.sv
