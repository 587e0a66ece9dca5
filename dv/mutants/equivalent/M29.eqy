# With demand equal to grant the difference is zero, so >= in place of > leaves the demand left as
# it was
[gold]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gold/rtl/olv_pkg.sv gold/rtl/olv_gp_assured.sv --top olv_gp_assured
prep -flatten -top olv_gp_assured
memory_map

[gate]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gate/rtl/olv_pkg.sv gate/rtl/olv_gp_assured.sv --top olv_gp_assured
prep -flatten -top olv_gp_assured
memory_map

[strategy sat]
use sat
depth 5
