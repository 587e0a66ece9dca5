# With the clear reduced to complete && cut, which can never hold, the word count keeps its value
# after a codeword ends instead of going to zero. The count is read only for a word without
# cw_first, and the burst unit sends such a word only inside an open codeword (its segmentation in
# the receiver's microarchitecture, section Burst unit), which rs_syn_env assumes on the gold copy.
[options]
mode prove

[engines]
abc scorr; dc2; pdr

[script]
read_slang -D SYNTHESIS gold/olv_gf_table_pkg.sv gold/olv_gf_pkg.sv gold/olv_usrx_pkg.sv gold/olv_rs_syn.sv rs_syn_env.sv --top olv_rs_syn
hierarchy -top olv_rs_syn
proc
flatten
rename olv_rs_syn gold
hierarchy -top gold
design -stash gold
read_slang -D SYNTHESIS gate/olv_gf_table_pkg.sv gate/olv_gf_pkg.sv gate/olv_usrx_pkg.sv gate/olv_rs_syn.sv --top olv_rs_syn
hierarchy -top olv_rs_syn
proc
flatten
rename olv_rs_syn gate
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
# Both copies start from zero only so that register correspondence can pair them up. The first
# cycle applies the reset, which sets every control register.
setundef -zero -init
prep -top miter_top

[files]
gold/olv_gf_table_pkg.sv gold/rtl/usrx/olv_gf_table_pkg.sv
gold/olv_gf_pkg.sv gold/rtl/usrx/olv_gf_pkg.sv
gold/olv_usrx_pkg.sv gold/rtl/usrx/olv_usrx_pkg.sv
gold/olv_rs_syn.sv gold/rtl/usrx/olv_rs_syn.sv
gate/olv_gf_table_pkg.sv gate/rtl/usrx/olv_gf_table_pkg.sv
gate/olv_gf_pkg.sv gate/rtl/usrx/olv_gf_pkg.sv
gate/olv_usrx_pkg.sv gate/rtl/usrx/olv_usrx_pkg.sv
gate/olv_rs_syn.sv gate/rtl/usrx/olv_rs_syn.sv
rs_syn_env.sv
miter_top.v
