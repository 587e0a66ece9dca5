# Packer invariants at 4 T-CONTs, 2 ONUs and 64-word frames, on symbolic lists and quiet windows.
# safety_*: every record is the next one of the reference packing (record), with its StartTime
#   (start), never overlaps, stays in the frame and keeps its ONU's burst contiguous (place); reads
#   stay on the lists of open ONUs, stalled records hold and pack_done comes right after the last
#   record (access). Each group is a bounded model check to depth 24 of its own, so the four run in
#   parallel, and each merges equivalent registers and gates first, which makes the deeper steps
#   about three times faster. A longest walk (4 records) completes by step 18, so this depth covers it with up to
#   six cycles of stall or restart. An unbounded proof of the same properties by PDR did not
#   converge within an hour, so it is not run here.
# live: with no stall and no abandon, pack_done within 2 * 4 + 7 cycles of the pack phase start
#   (the bound is exact: 2 * 4 + 6 fails). Bounded model check to depth 30.
# cover: full normal and fallback walks, a walk behind a quiet prefix and a stalled record are
#   reachable, so the assumptions leave the properties something to check.

[tasks]
safety_record safety
safety_start safety
safety_place safety
safety_access safety
live
cover

[options]
safety: mode bmc
safety: depth 24
live: mode bmc
live: depth 30
cover: mode cover
cover: depth 24

[engines]
safety: abc scorr; dc2; bmc3
live: abc bmc3
cover: smtbmc yices

[script]
safety_record: read_slang -D SYNTHESIS -D PK_FORMAL_RECORD olv_pkg.sv olv_pk_quiet.sv olv_pk.sv pk_formal.sv --top pk_formal
safety_start: read_slang -D SYNTHESIS -D PK_FORMAL_START olv_pkg.sv olv_pk_quiet.sv olv_pk.sv pk_formal.sv --top pk_formal
safety_place: read_slang -D SYNTHESIS -D PK_FORMAL_PLACE olv_pkg.sv olv_pk_quiet.sv olv_pk.sv pk_formal.sv --top pk_formal
safety_access: read_slang -D SYNTHESIS -D PK_FORMAL_ACCESS olv_pkg.sv olv_pk_quiet.sv olv_pk.sv pk_formal.sv --top pk_formal
live: read_slang -D SYNTHESIS -D PK_FORMAL_LIVE olv_pkg.sv olv_pk_quiet.sv olv_pk.sv pk_formal.sv --top pk_formal
cover: read_slang -D SYNTHESIS -D PK_FORMAL_RECORD -D PK_FORMAL_START -D PK_FORMAL_PLACE -D PK_FORMAL_ACCESS olv_pkg.sv olv_pk_quiet.sv olv_pk.sv pk_formal.sv --top pk_formal
prep -top pk_formal

[files]
../../../rtl/olv_pkg.sv
../../../rtl/olv_pk_quiet.sv
../../../rtl/olv_pk.sv
pk_formal.sv
