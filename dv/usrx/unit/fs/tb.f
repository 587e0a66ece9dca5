// FS burst parser unit test
rtl/usrx/olv_gf_table_pkg.sv
rtl/usrx/olv_gf_pkg.sv
rtl/usrx/olv_usrx_pkg.sv
rtl/usrx/olv_bch_hec.sv
rtl/usrx/olv_usrx_fs_header.sv
rtl/usrx/olv_usrx_fs_bip.sv
rtl/usrx/olv_usrx_fs_ploam.sv
rtl/usrx/olv_usrx_fs.sv
dv/usrx/unit/fs/tb.sv
