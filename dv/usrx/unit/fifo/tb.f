// Receiver FIFO unit test
rtl/macros/fakeregfile_128x64.sv
rtl/olv_ram_1r1w.sv
rtl/usrx/olv_usrx_fifo.sv
dv/usrx/unit/fifo/tb.sv
