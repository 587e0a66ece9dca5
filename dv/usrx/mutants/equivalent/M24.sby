# The high-water probe is not synthesized, and at equal occupancy the probe reloads the value it
# already holds. We read the sources without SYNTHESIS and keep the probe so that it is compared.
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS --no-implicit-memories gold/olv_gf_table_pkg.sv gold/olv_gf_pkg.sv gold/olv_usrx_pkg.sv gold/fakeregfile_128x64.sv gold/olv_ram_1r1w.sv gold/olv_usrx_fifo.sv gold/olv_rs_buf.sv --ignore-assertions --blackboxed-module fakeregfile_128x64 --top olv_rs_buf
script step.ys
rename olv_rs_buf gold
design -stash gold
read_slang -U SYNTHESIS --no-implicit-memories gate/olv_gf_table_pkg.sv gate/olv_gf_pkg.sv gate/olv_usrx_pkg.sv gate/fakeregfile_128x64.sv gate/olv_ram_1r1w.sv gate/olv_usrx_fifo.sv gate/olv_rs_buf.sv --ignore-assertions --blackboxed-module fakeregfile_128x64 --top olv_rs_buf
script step.ys
rename olv_rs_buf gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter

[file step.ys]
# Registers become inputs (present state) and outputs (next state)
setattr -set keep 1 w:occupancy_high
prep -flatten -top olv_rs_buf
memory_map
async2sync
autoname
expose -dff -evert-dff
# Macro pins become ports named after their instance
expose -evert t:fakeregfile*
delete =A:blackbox
opt_clean

[files]
gold/olv_gf_table_pkg.sv gold/rtl/usrx/olv_gf_table_pkg.sv
gold/olv_gf_pkg.sv gold/rtl/usrx/olv_gf_pkg.sv
gold/olv_usrx_pkg.sv gold/rtl/usrx/olv_usrx_pkg.sv
gold/fakeregfile_128x64.sv gold/rtl/macros/fakeregfile_128x64.sv
gold/olv_ram_1r1w.sv gold/rtl/olv_ram_1r1w.sv
gold/olv_usrx_fifo.sv gold/rtl/usrx/olv_usrx_fifo.sv
gold/olv_rs_buf.sv gold/rtl/usrx/olv_rs_buf.sv
gate/olv_gf_table_pkg.sv gate/rtl/usrx/olv_gf_table_pkg.sv
gate/olv_gf_pkg.sv gate/rtl/usrx/olv_gf_pkg.sv
gate/olv_usrx_pkg.sv gate/rtl/usrx/olv_usrx_pkg.sv
gate/fakeregfile_128x64.sv gate/rtl/macros/fakeregfile_128x64.sv
gate/olv_ram_1r1w.sv gate/rtl/olv_ram_1r1w.sv
gate/olv_usrx_fifo.sv gate/rtl/usrx/olv_usrx_fifo.sv
gate/olv_rs_buf.sv gate/rtl/usrx/olv_rs_buf.sv
