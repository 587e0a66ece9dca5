// HEC decoder unit test
rtl/usrx/olv_gf_table_pkg.sv
rtl/usrx/olv_gf_pkg.sv
rtl/usrx/olv_usrx_pkg.sv
rtl/usrx/olv_bch_hec.sv
dv/usrx/unit/hec/tb.sv
