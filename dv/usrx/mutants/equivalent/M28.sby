# The table function writes one entry past the header positions, which falls outside its packed
# table and is dropped, so the constant tables are unchanged at both header widths
# The front end rejects a constant index past an array, so both copies are read with that check
# lowered to a warning.
[tasks]
fs
xgem

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
fs: read_slang -D SYNTHESIS --no-implicit-memories -Wno-index-oob gold/olv_gf_table_pkg.sv gold/olv_gf_pkg.sv gold/olv_usrx_pkg.sv gold/olv_bch_hec.sv --top olv_bch_hec -G HeaderW=32
xgem: read_slang -D SYNTHESIS --no-implicit-memories -Wno-index-oob gold/olv_gf_table_pkg.sv gold/olv_gf_pkg.sv gold/olv_usrx_pkg.sv gold/olv_bch_hec.sv --top olv_bch_hec -G HeaderW=64
script step.ys
rename olv_bch_hec gold
design -stash gold
fs: read_slang -D SYNTHESIS --no-implicit-memories -Wno-index-oob gate/olv_gf_table_pkg.sv gate/olv_gf_pkg.sv gate/olv_usrx_pkg.sv gate/olv_bch_hec.sv --top olv_bch_hec -G HeaderW=32
xgem: read_slang -D SYNTHESIS --no-implicit-memories -Wno-index-oob gate/olv_gf_table_pkg.sv gate/olv_gf_pkg.sv gate/olv_usrx_pkg.sv gate/olv_bch_hec.sv --top olv_bch_hec -G HeaderW=64
script step.ys
rename olv_bch_hec gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter

[file step.ys]
# Registers become inputs (present state) and outputs (next state)
prep -flatten -top olv_bch_hec
memory_map
async2sync
autoname
expose -dff -evert-dff
opt_clean

[files]
gold/olv_gf_table_pkg.sv gold/rtl/usrx/olv_gf_table_pkg.sv
gold/olv_gf_pkg.sv gold/rtl/usrx/olv_gf_pkg.sv
gold/olv_usrx_pkg.sv gold/rtl/usrx/olv_usrx_pkg.sv
gold/olv_bch_hec.sv gold/rtl/usrx/olv_bch_hec.sv
gate/olv_gf_table_pkg.sv gate/rtl/usrx/olv_gf_table_pkg.sv
gate/olv_gf_pkg.sv gate/rtl/usrx/olv_gf_pkg.sv
gate/olv_usrx_pkg.sv gate/rtl/usrx/olv_usrx_pkg.sv
gate/olv_bch_hec.sv gate/rtl/usrx/olv_bch_hec.sv
