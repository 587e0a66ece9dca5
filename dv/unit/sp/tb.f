// olv_sp unit test
rtl/olv_pkg.sv
rtl/olv_sp_div.sv
rtl/olv_sp.sv
dv/unit/sp/sp_ref.sv
dv/unit/sp/tb.sv
