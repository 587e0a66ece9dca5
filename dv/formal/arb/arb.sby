# SRAM arbitration in the memory block at 4 T-CONTs and 2 ONUs, co build.
# prove: at most one grant per SRAM path and cycle, a grant only to a requester and in priority
#   order, the winners' addresses, lanes and data on their lanes, and read data returned to the
#   reader exactly ReadLatency cycles later. Unbounded, by k-induction.
# cover: contention on both SRAMs and reads returned, so the properties have traffic to check.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS olv_pkg.sv olv_ram_sp.sv olv_arb.sv olv_mem.sv arb_formal.sv --top arb_formal
prep -top arb_formal

[files]
../../../rtl/olv_pkg.sv
../../../rtl/olv_ram_sp.sv
../../../rtl/olv_arb.sv
../../../rtl/olv_mem.sv
arb_formal.sv
