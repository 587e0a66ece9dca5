// olv_rs_buf unit test
rtl/usrx/olv_usrx_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/olv_ram_1r1w.sv
rtl/usrx/olv_usrx_fifo.sv
rtl/usrx/olv_rs_buf.sv
dv/usrx/unit/buf/tb.sv
