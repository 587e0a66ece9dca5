# HEC decoder at 32 and 64 bits: for every header and every pattern of up to two flipped bits the
# decoder gives back the header, flagged corrected when a bit flipped, and for every pattern of
# three it fails and leaves the bits as received.
#
# The decoder is a three-stage pipeline with no other state, so every output is the same function
# of the input three cycles before. The script turns its registers into wires (flop_wires.v) and
# stops if any register is left, which makes the check a single combinational step that needs no
# induction. A codeword's syndromes cancel only by parity, which the SAT solvers cannot find over
# 51 free data bits, so ABC first collapses the logic into BDDs, where they cancel exactly. The
# BDD step takes most of the time: about 75 s of CPU for the wide task and 10 s for the narrow
# one.

[tasks]
narrow
wide

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
narrow: read_slang -D SYNTHESIS -G HeaderW=32 olv_gf_table_pkg.sv olv_gf_pkg.sv olv_usrx_pkg.sv olv_bch_hec.sv hec_formal.sv --top hec_formal
wide: read_slang -D SYNTHESIS -G HeaderW=64 olv_gf_table_pkg.sv olv_gf_pkg.sv olv_usrx_pkg.sv olv_bch_hec.sv hec_formal.sv --top hec_formal
prep -flatten -top hec_formal
techmap -map flop_wires.v
select -assert-none t:$*ff* t:$*dff* t:$*DFF* t:$*dlatch* t:$*mem*
techmap
opt -fast
abc -script +strash;collapse,-r;muxes;strash
lut2mux
opt -fast

[files]
../../../../rtl/usrx/olv_gf_table_pkg.sv
../../../../rtl/usrx/olv_gf_pkg.sv
../../../../rtl/usrx/olv_usrx_pkg.sv
../../../../rtl/usrx/olv_bch_hec.sv
hec_formal.sv
flop_wires.v
