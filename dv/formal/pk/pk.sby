# Packer invariants at 4 T-CONTs, 2 ONUs and 64-word frames, on symbolic lists and quiet windows.
# safety_bmc: every record is the next one of the reference packing, with its StartTime, never
#   overlaps, stays in the frame and keeps its ONU's burst contiguous; reads stay on the lists of
#   open ONUs; stalled records hold; pack_done comes right after the last record. Bounded model
#   check to depth 24. A longest walk (4 records) completes by step 18, so this depth covers it
#   with up to six cycles of stall or restart. An unbounded proof of the same properties by PDR
#   did not converge within an hour, so it is not run here.
# live: with no stall and no abandon, pack_done within 2 * 4 + 7 cycles of the pack phase start
#   (the bound is exact: 2 * 4 + 6 fails). Bounded model check to depth 30.
# cover: full normal and fallback walks, a walk behind a quiet prefix and a stalled record are
#   reachable, so the assumptions leave the properties something to check.

[tasks]
safety_bmc
live
cover

[options]
safety_bmc: mode bmc
safety_bmc: depth 24
live: mode bmc
live: depth 30
cover: mode cover
cover: depth 24

[engines]
safety_bmc: abc bmc3
live: abc bmc3
cover: smtbmc yices

[script]
~live: read_slang -D SYNTHESIS olv_pkg.sv olv_pk_quiet.sv olv_pk.sv pk_formal.sv --top pk_formal
live: read_slang -D SYNTHESIS -D PK_FORMAL_LIVE olv_pkg.sv olv_pk_quiet.sv olv_pk.sv pk_formal.sv --top pk_formal
prep -top pk_formal

[files]
../../../rtl/olv_pkg.sv
../../../rtl/olv_pk_quiet.sv
../../../rtl/olv_pk.sv
pk_formal.sv
