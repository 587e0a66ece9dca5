# The extra loop index lies past the last window, so the prefix compare reads a value outside the
# array, which the unit never writes; the quiet-window table is otherwise the same on both sides.
[gold]
read_slang -D SYNTHESIS gold/rtl/olv_pkg.sv gold/rtl/olv_pk_quiet.sv --top olv_pk_quiet
prep -flatten -top olv_pk_quiet
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/olv_pkg.sv gate/rtl/olv_pk_quiet.sv --top olv_pk_quiet
prep -flatten -top olv_pk_quiet
memory_map

[strategy sat]
use sat
depth 5
