// Top-level testbench around the receiver's netlist; the make rule puts cell models and netlist ahead
rtl/usrx/olv_gf_table_pkg.sv
rtl/usrx/olv_gf_pkg.sv
rtl/usrx/olv_usrx_pkg.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeregfile_128x64.sv
dv/usrx/gate/olv_usrx_netlist.sv
+incdir+dv/usrx/tb
dv/usrx/tb/olv_usrx_codec_pkg.sv
dv/usrx/tb/olv_usrx_model_pkg.sv
dv/usrx/tb/olv_usrx_if.sv
dv/usrx/tb/olv_usrx_env_pkg.sv
dv/usrx/tb/tb_top.sv
