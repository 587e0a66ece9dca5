// Packer and emitter unit test
rtl/olv_pkg.sv
rtl/olv_pk_quiet.sv
rtl/olv_pk.sv
rtl/olv_emit.sv
dv/unit/pk/tb.sv
