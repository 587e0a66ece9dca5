// olv_seq unit test
rtl/olv_pkg.sv
rtl/olv_seq.sv
dv/unit/seq/tb.sv
