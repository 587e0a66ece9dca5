# Four 32-bit macros never cover a width with fewer bits or fewer macros than one more 128-bit
# macro, so every SRAM keeps its tiling. The co build has every SRAM of the sr build and the hint
# lanes besides.
[gold]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gold/rtl/olv_pkg.sv gold/rtl/macros/fakeram_256x128.sv gold/rtl/macros/fakeram_256x64.sv gold/rtl/macros/fakeram7_256x34.sv gold/rtl/macros/fakeram7_256x32.sv gold/rtl/olv_ram_sp.sv gold/rtl/olv_arb.sv gold/rtl/olv_mem.sv --top olv_mem --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_256x32
prep -flatten -top olv_mem
memory_map
# Every macro pin becomes a port named after its instance, so a change of tiling shows as a
# change of ports
expose -evert olv_mem/t:fakeram*
delete =A:blackbox

[gate]
read_slang -D SYNTHESIS -D OLV_BUILD_CO gate/rtl/olv_pkg.sv gate/rtl/macros/fakeram_256x128.sv gate/rtl/macros/fakeram_256x64.sv gate/rtl/macros/fakeram7_256x34.sv gate/rtl/macros/fakeram7_256x32.sv gate/rtl/olv_ram_sp.sv gate/rtl/olv_arb.sv gate/rtl/olv_mem.sv --top olv_mem --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_256x32
prep -flatten -top olv_mem
memory_map
# Every macro pin becomes a port named after its instance, so a change of tiling shows as a
# change of ports
expose -evert olv_mem/t:fakeram*
delete =A:blackbox

# One partition for the whole memory: split per bit it makes thousands of tiny ones
[collect *]
group *

[strategy sat]
use sat
depth 5
