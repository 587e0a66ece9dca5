# The extra loop index lies past the last PLOAMu entry, so its writes fall outside the table and
# are dropped
[gold]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gold/rtl/olv_pkg.sv gold/rtl/olv_cfg_ploam.sv --top olv_cfg_ploam
prep -flatten -top olv_cfg_ploam
memory_map

[gate]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gate/rtl/olv_pkg.sv gate/rtl/olv_cfg_ploam.sv --top olv_cfg_ploam
prep -flatten -top olv_cfg_ploam
memory_map

[strategy sat]
use sat
depth 5
