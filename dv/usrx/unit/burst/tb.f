// Burst receiver unit test
rtl/usrx/olv_usrx_pkg.sv
rtl/usrx/olv_usrx_fifo.sv
rtl/usrx/olv_usrx_burst.sv
dv/usrx/unit/burst/tb.sv
