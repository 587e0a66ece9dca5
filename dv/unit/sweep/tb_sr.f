// Sweep engine unit test, sr build
rtl/olv_pkg.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_256x32.sv
rtl/olv_ram_sp.sv
rtl/olv_arb.sv
rtl/olv_mem.sv
rtl/olv_rpt_demand.sv
rtl/olv_sp_stage.sv
rtl/olv_sp_grant.sv
rtl/olv_gp_fixed.sv
rtl/olv_gp_assured.sv
rtl/olv_sweep_fifo.sv
rtl/olv_sweep_round.sv
rtl/olv_sweep_charge.sv
rtl/olv_sweep_sums.sv
rtl/olv_sweep_weigh.sv
rtl/olv_sweep.sv
dv/unit/sp/sp_ref.sv
dv/unit/sweep/tb.sv
