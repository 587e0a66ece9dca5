// Olivet-DBA synthesis sources; the macros are black boxes
rtl/olv_pkg.sv
rtl/olv_rst_sync.sv
rtl/olv_ram_sp.sv
rtl/olv_arb.sv
rtl/olv_mem.sv
rtl/olv_seq.sv
rtl/olv_cfg_pkg.sv
rtl/olv_cfg_cmd_queue.sv
rtl/olv_cfg_cmd_exec.sv
rtl/olv_cfg_commit.sv
rtl/olv_cfg_cmd.sv
rtl/olv_cfg_ploam.sv
rtl/olv_cfg.sv
rtl/olv_rpt_demand.sv
rtl/olv_rpt.sv
rtl/olv_hint.sv
rtl/olv_gp_fixed.sv
rtl/olv_gp_assured.sv
rtl/olv_sweep_fifo.sv
rtl/olv_sweep_round.sv
rtl/olv_sweep_charge.sv
rtl/olv_sweep_sums.sv
rtl/olv_sweep_weigh.sv
rtl/olv_sweep.sv
rtl/olv_sp_div.sv
rtl/olv_sp_stage.sv
rtl/olv_sp_grant.sv
rtl/olv_sp.sv
rtl/olv_pk_quiet.sv
rtl/olv_pk.sv
rtl/olv_emit.sv
rtl/olv_dba.sv
