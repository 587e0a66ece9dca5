// Control unit test, a small unit and one of the shipped sizes
rtl/usrx/olv_usrx_pkg.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_256x32.sv
rtl/olv_ram_sp.sv
rtl/usrx/olv_usrx_ctl.sv
dv/usrx/unit/ctl/tb.sv
