dv/tb/olv_regs_pkg.sv
dv/tb/olv_model_pkg.sv
dv/tb/olv_scoreboard_pkg.sv
dv/unit/model/tb.sv
