# One read more in flight on the commit sweep. The fault changes the read check only where
# tc_in_flight equals SweepDepth, and the check counts only while the copy FIFO is empty. We prove
# in two steps: flight shows that the original never has more than ReadLatency reads in flight
# with the FIFO empty, and step shows that from any state that keeps to this, both copies give the
# same outputs and the same next state. From their common reset the two copies therefore never
# part.
[tasks]
flight
step

[options]
mode prove
step: depth 1

[engines]
flight: abc pdr
step: smtbmc yices

[script]
flight: read_slang -D SYNTHESIS -D ENV_ASSUME -D ENV_CHECK_FLIGHT gold/olv_pkg.sv gold/olv_cfg_cmd.sv cfg_cmd_env.sv --top olv_cfg_cmd
flight: prep -flatten -top olv_cfg_cmd
step: read_slang -D SYNTHESIS -D ENV_ASSUME -D ENV_ASSUME_FLIGHT gold/olv_pkg.sv gold/olv_cfg_cmd.sv cfg_cmd_env.sv --top olv_cfg_cmd
step: script step.ys
step: rename olv_cfg_cmd gold
step: design -stash gold
step: read_slang -D SYNTHESIS gate/olv_pkg.sv gate/olv_cfg_cmd.sv cfg_cmd_env.sv --top olv_cfg_cmd
step: script step.ys
step: rename olv_cfg_cmd gate
step: design -stash gate
step: design -copy-from gold -as gold gold
step: design -copy-from gate -as gate gate
step: miter -equiv -flatten -make_assert gold gate miter
step: hierarchy -top miter
step: prep -top miter

[file step.ys]
# Registers become inputs (present state) and outputs (next state)
prep -flatten -top olv_cfg_cmd
memory_map
async2sync
autoname
expose -dff -evert-dff
opt_clean

[files]
gold/olv_pkg.sv gold/rtl/olv_pkg.sv
gold/olv_cfg_cmd.sv gold/rtl/olv_cfg_cmd.sv
gate/olv_pkg.sv gate/rtl/olv_pkg.sv
gate/olv_cfg_cmd.sv gate/rtl/olv_cfg_cmd.sv
cfg_cmd_env.sv
