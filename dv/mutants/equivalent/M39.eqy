# Internal names are hidden, so that the proof compares the outputs only and no differing inner
# net becomes a cut point.
# When the room equals the cap on a cut grant, both branches grant exactly that room and judge it
# against the minimum grant alike, so < and <= give the same outcome
[gold]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gold/rtl/olv_pkg.sv gold/rtl/olv_sp_grant.sv --top olv_sp_grant
prep -flatten -top olv_sp_grant
rename -hide w:* i:* o:* %u %d
memory_map

[gate]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gate/rtl/olv_pkg.sv gate/rtl/olv_sp_grant.sv --top olv_sp_grant
prep -flatten -top olv_sp_grant
rename -hide w:* i:* o:* %u %d
memory_map

[strategy sat]
use sat
depth 5
