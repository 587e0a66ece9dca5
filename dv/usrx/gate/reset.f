// Reset check around the receiver's netlist; the make rule puts cell models and netlist ahead
rtl/usrx/olv_gf_table_pkg.sv
rtl/usrx/olv_gf_pkg.sv
rtl/usrx/olv_usrx_pkg.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeregfile_128x64.sv
dv/usrx/gate/olv_usrx_netlist.sv
dv/usrx/gate/tb_reset.sv
