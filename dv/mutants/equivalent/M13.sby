# A flush or the end of a walk sets the selection flag instead of clearing it. The flag is used only
# during a walk, and every walk begins with a launch that clears it.
[options]
mode prove

[engines]
abc scorr; dc2; pdr

[script]
read_slang -D SYNTHESIS gold/olv_pkg.sv gold/olv_pk_quiet.sv gold/olv_pk.sv --top olv_pk
hierarchy -top olv_pk
proc
flatten
rename olv_pk gold
hierarchy -top gold
design -stash gold
read_slang -D SYNTHESIS gate/olv_pkg.sv gate/olv_pk_quiet.sv gate/olv_pk.sv --top olv_pk
hierarchy -top olv_pk
proc
flatten
rename olv_pk gate
hierarchy -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
read_verilog -formal miter_top.v
hierarchy -top miter_top
proc
flatten
setundef -undriven -anyseq
# Every register has a reset, which the first cycle applies. The common zero start is there only
# so that register correspondence can pair up the two copies.
setundef -zero -init
prep -top miter_top

[files]
gold/olv_pkg.sv gold/rtl/olv_pkg.sv
gold/olv_pk_quiet.sv gold/rtl/olv_pk_quiet.sv
gold/olv_pk.sv gold/rtl/olv_pk.sv
gate/olv_pkg.sv gate/rtl/olv_pkg.sv
gate/olv_pk_quiet.sv gate/rtl/olv_pk_quiet.sv
gate/olv_pk.sv gate/rtl/olv_pk.sv
miter_top.v
