// Top-level testbench, co build, full size
-f rtl/olv_co.f
+define+OLV_BUILD_CO
+incdir+dv/tb
dv/tb/olv_regs_pkg.sv
dv/tb/olv_model_pkg.sv
dv/tb/olv_scoreboard_pkg.sv
dv/tb/olv_dba_if.sv
dv/tb/olv_env_pkg.sv
dv/tb/tb_top.sv
