// Intake, demand update and hint port unit test
rtl/olv_pkg.sv
rtl/olv_seq.sv
rtl/olv_rpt_demand.sv
rtl/olv_rpt.sv
rtl/olv_hint.sv
dv/unit/rpt/tb.sv
