// Upstream burst receiver synthesis sources; the macros are black boxes
rtl/usrx/olv_gf_table_pkg.sv
rtl/usrx/olv_gf_pkg.sv
rtl/usrx/olv_usrx_pkg.sv
rtl/olv_rst_sync.sv
rtl/olv_ram_sp.sv
rtl/olv_ram_1r1w.sv
rtl/usrx/olv_usrx_fifo.sv
rtl/usrx/olv_bch_hec.sv
rtl/usrx/olv_usrx_burst.sv
rtl/usrx/olv_rs_syn.sv
rtl/usrx/olv_rs_kes.sv
rtl/usrx/olv_rs_chien.sv
rtl/usrx/olv_rs_buf.sv
rtl/usrx/olv_usrx_fs_header.sv
rtl/usrx/olv_usrx_fs_bip.sv
rtl/usrx/olv_usrx_fs_ploam.sv
rtl/usrx/olv_usrx_fs.sv
rtl/usrx/olv_usrx_xgem.sv
rtl/usrx/olv_usrx_ctl.sv
rtl/usrx/olv_usrx.sv
