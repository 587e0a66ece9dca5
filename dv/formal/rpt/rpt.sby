# Allocation-status intake at 4 T-CONTs, granted whenever it asks as the memory's blind path does.
# prove: a write is requested exactly for a record accepted in the cycle after its arrival, and
#   goes to its slot and to the status lane of that cycle's parity with its fields; only a failed
#   CRC counts. Unbounded, by PDR.
# cover: back-to-back writes, a write across a parity change into either lane, and a failed CRC
#   with a saturated buffer occupancy.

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
