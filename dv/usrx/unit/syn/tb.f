// olv_rs_syn unit test
rtl/usrx/olv_gf_table_pkg.sv
rtl/usrx/olv_gf_pkg.sv
rtl/usrx/olv_usrx_pkg.sv
rtl/usrx/olv_rs_syn.sv
dv/usrx/unit/syn/tb.sv
