// olv_cfg unit test
rtl/olv_pkg.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_256x32.sv
rtl/olv_ram_sp.sv
rtl/olv_arb.sv
rtl/olv_mem.sv
rtl/olv_cfg_pkg.sv
rtl/olv_cfg_cmd_queue.sv
rtl/olv_cfg_cmd_exec.sv
rtl/olv_cfg_commit.sv
rtl/olv_cfg_cmd.sv
rtl/olv_cfg_ploam.sv
rtl/olv_cfg.sv
dv/unit/cfg/tb.sv
