# The extra loop index is one past the twelve PLOAMu words, so its write falls outside the message
# slot and is dropped
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --no-implicit-memories gold/olv_gf_table_pkg.sv gold/olv_gf_pkg.sv gold/olv_usrx_pkg.sv gold/olv_bch_hec.sv gold/olv_usrx_fs.sv --top olv_usrx_fs
script step.ys
rename olv_usrx_fs gold
design -stash gold
read_slang -D SYNTHESIS --no-implicit-memories gate/olv_gf_table_pkg.sv gate/olv_gf_pkg.sv gate/olv_usrx_pkg.sv gate/olv_bch_hec.sv gate/olv_usrx_fs.sv --top olv_usrx_fs
script step.ys
rename olv_usrx_fs gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter

[file step.ys]
# Registers become inputs (present state) and outputs (next state)
prep -flatten -top olv_usrx_fs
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
gold/olv_usrx_fs.sv gold/rtl/usrx/olv_usrx_fs.sv
gate/olv_gf_table_pkg.sv gate/rtl/usrx/olv_gf_table_pkg.sv
gate/olv_gf_pkg.sv gate/rtl/usrx/olv_gf_pkg.sv
gate/olv_usrx_pkg.sv gate/rtl/usrx/olv_usrx_pkg.sv
gate/olv_bch_hec.sv gate/rtl/usrx/olv_bch_hec.sv
gate/olv_usrx_fs.sv gate/rtl/usrx/olv_usrx_fs.sv
