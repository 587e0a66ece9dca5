# Configuration command queue at 4 T-CONTs and 2 ONUs, behind the frame sequencer, with the
# strobe, the other units' done pulses and the SRAM grants left free.
# prove: a push is refused exactly when its op is illegal or the queue holds cmd_depth entries,
#   and a refused push changes nothing. A tracked command keeps its op and arguments and reaches
#   the head after exactly the commands pushed before it, so commands leave in order and none is
#   lost or duplicated. Unbounded, by k-induction, at cmd_depth 4 and 2. The harness also proves
#   the invariants the induction needs: valid entries run from the head, the engine and the commit
#   sweep only ever work on a head of their own kind, and the sequencer starts a commit phase only
#   for a pending COMMIT.
# cover: a COMMIT leaves at the end of its commit phase, a command leaves after others, and a
#   full queue refuses a push.

[tasks]
prove_d4 prove
prove_d2 prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
~prove_d2: read_slang -D SYNTHESIS olv_pkg.sv olv_cfg_pkg.sv olv_seq.sv olv_cfg_cmd_queue.sv olv_cfg_cmd_exec.sv olv_cfg_commit.sv olv_cfg_cmd.sv cfg_cmd_formal.sv --top cfg_cmd_formal
prove_d2: read_slang -D SYNTHESIS -G CmdDepth=2 olv_pkg.sv olv_cfg_pkg.sv olv_seq.sv olv_cfg_cmd_queue.sv olv_cfg_cmd_exec.sv olv_cfg_commit.sv olv_cfg_cmd.sv cfg_cmd_formal.sv --top cfg_cmd_formal
prep -top cfg_cmd_formal

[files]
../../../rtl/olv_pkg.sv
../../../rtl/olv_cfg_pkg.sv
../../../rtl/olv_seq.sv
../../../rtl/olv_cfg_cmd_queue.sv
../../../rtl/olv_cfg_cmd_exec.sv
../../../rtl/olv_cfg_commit.sv
../../../rtl/olv_cfg_cmd.sv
cfg_cmd_formal.sv
