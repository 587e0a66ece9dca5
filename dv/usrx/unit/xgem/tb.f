// XGEM delineation unit test
rtl/usrx/olv_gf_table_pkg.sv
rtl/usrx/olv_gf_pkg.sv
rtl/usrx/olv_usrx_pkg.sv
rtl/usrx/olv_bch_hec.sv
rtl/usrx/olv_usrx_xgem.sv
dv/usrx/unit/xgem/tb.sv
