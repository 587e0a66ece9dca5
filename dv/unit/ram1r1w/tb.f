// olv_ram_1r1w unit test
rtl/macros/fakeregfile_128x64.sv
rtl/olv_ram_1r1w.sv
dv/unit/ram1r1w/tb.sv
