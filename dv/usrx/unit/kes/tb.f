// Key-equation solver unit test
rtl/usrx/olv_gf_table_pkg.sv
rtl/usrx/olv_gf_pkg.sv
rtl/usrx/olv_usrx_pkg.sv
rtl/usrx/olv_rs_kes.sv
dv/usrx/unit/kes/tb.sv
