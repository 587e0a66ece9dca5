# The extra loop index is one past the nineteen global counters, and a read of it is selected only
# when the address decode has already found the index below nineteen, so it is never taken
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --no-implicit-memories gold/olv_gf_table_pkg.sv gold/olv_gf_pkg.sv gold/olv_usrx_pkg.sv gold/fakeram_256x128.sv gold/fakeram_256x64.sv gold/fakeram7_256x34.sv gold/fakeram7_256x32.sv gold/olv_ram_sp.sv gold/olv_usrx_ctl.sv --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_256x32 --top olv_usrx_ctl
script step.ys
rename olv_usrx_ctl gold
design -stash gold
read_slang -D SYNTHESIS --no-implicit-memories gate/olv_gf_table_pkg.sv gate/olv_gf_pkg.sv gate/olv_usrx_pkg.sv gate/fakeram_256x128.sv gate/fakeram_256x64.sv gate/fakeram7_256x34.sv gate/fakeram7_256x32.sv gate/olv_ram_sp.sv gate/olv_usrx_ctl.sv --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_256x32 --top olv_usrx_ctl
script step.ys
rename olv_usrx_ctl gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter

[file step.ys]
# Registers become inputs (present state) and outputs (next state)
prep -flatten -top olv_usrx_ctl
memory_map
async2sync
autoname
expose -dff -evert-dff
# Macro pins become ports named after their instance
expose -evert t:fakeram*
delete =A:blackbox
opt_clean

[files]
gold/olv_gf_table_pkg.sv gold/rtl/usrx/olv_gf_table_pkg.sv
gold/olv_gf_pkg.sv gold/rtl/usrx/olv_gf_pkg.sv
gold/olv_usrx_pkg.sv gold/rtl/usrx/olv_usrx_pkg.sv
gold/fakeram_256x128.sv gold/rtl/macros/fakeram_256x128.sv
gold/fakeram_256x64.sv gold/rtl/macros/fakeram_256x64.sv
gold/fakeram7_256x34.sv gold/rtl/macros/fakeram7_256x34.sv
gold/fakeram7_256x32.sv gold/rtl/macros/fakeram7_256x32.sv
gold/olv_ram_sp.sv gold/rtl/olv_ram_sp.sv
gold/olv_usrx_ctl.sv gold/rtl/usrx/olv_usrx_ctl.sv
gate/olv_gf_table_pkg.sv gate/rtl/usrx/olv_gf_table_pkg.sv
gate/olv_gf_pkg.sv gate/rtl/usrx/olv_gf_pkg.sv
gate/olv_usrx_pkg.sv gate/rtl/usrx/olv_usrx_pkg.sv
gate/fakeram_256x128.sv gate/rtl/macros/fakeram_256x128.sv
gate/fakeram_256x64.sv gate/rtl/macros/fakeram_256x64.sv
gate/fakeram7_256x34.sv gate/rtl/macros/fakeram7_256x34.sv
gate/fakeram7_256x32.sv gate/rtl/macros/fakeram7_256x32.sv
gate/olv_ram_sp.sv gate/rtl/olv_ram_sp.sv
gate/olv_usrx_ctl.sv gate/rtl/usrx/olv_usrx_ctl.sv
