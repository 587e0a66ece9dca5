// Reset check around the sr netlist; the make rule puts cell models and netlist ahead
rtl/olv_pkg.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_256x32.sv
dv/gate/olv_dba_netlist.sv
dv/tb/olv_regs_pkg.sv
dv/gate/tb_reset.sv
