# The extra loop index lies past the last counter, so its write falls outside the array and is
# dropped. The command unit and the PLOAMu table are the same on both sides and are compared at
# their pins only.
[gold]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gold/rtl/olv_pkg.sv gold/rtl/olv_cfg_pkg.sv gold/rtl/olv_cfg_cmd_queue.sv gold/rtl/olv_cfg_cmd_exec.sv gold/rtl/olv_cfg_commit.sv gold/rtl/olv_cfg_cmd.sv gold/rtl/olv_cfg_ploam.sv gold/rtl/olv_cfg.sv --top olv_cfg --keep-hierarchy
blackbox olv_cfg_cmd* olv_cfg_ploam*
prep -flatten -top olv_cfg
memory_map

[gate]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gate/rtl/olv_pkg.sv gate/rtl/olv_cfg_pkg.sv gate/rtl/olv_cfg_cmd_queue.sv gate/rtl/olv_cfg_cmd_exec.sv gate/rtl/olv_cfg_commit.sv gate/rtl/olv_cfg_cmd.sv gate/rtl/olv_cfg_ploam.sv gate/rtl/olv_cfg.sv --top olv_cfg --keep-hierarchy
blackbox olv_cfg_cmd* olv_cfg_ploam*
prep -flatten -top olv_cfg
memory_map

[strategy sat]
use sat
depth 5
