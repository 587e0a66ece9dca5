# HEC decoder at 32 and 64 bits, a new header every cycle: every pattern of up to two flips gives
# back the encoded header, flagged corrected when it flipped any bit, and every pattern of three
# fails with the header unchanged.

[tasks]
narrow
wide

[options]
narrow: mode prove
narrow: depth 5
wide: mode prove
wide: depth 5

[engines]
smtbmc yices

[script]
narrow: read_slang -D SYNTHESIS -D HEC_NARROW_ONLY olv_gf_table_pkg.sv olv_gf_pkg.sv olv_usrx_pkg.sv olv_bch_hec.sv hec_formal.sv --top hec_formal
wide: read_slang -D SYNTHESIS -D HEC_WIDE_ONLY olv_gf_table_pkg.sv olv_gf_pkg.sv olv_usrx_pkg.sv olv_bch_hec.sv hec_formal.sv --top hec_formal
prep -top hec_formal

[files]
../../../../rtl/usrx/olv_gf_table_pkg.sv
../../../../rtl/usrx/olv_gf_pkg.sv
../../../../rtl/usrx/olv_usrx_pkg.sv
../../../../rtl/usrx/olv_bch_hec.sv
hec_formal.sv
