# One status record per descriptor, in order, through the burst unit, delay buffer and FS parser
# at 4 descriptors, 2 complete bursts, 2 tokens and 16 words of buffer. Descriptors, line words,
# event keys and the PLOAMu sink are free, and the line keeps the PHY adaptation's event rules.
# The receiver is enabled and FEC is off (see the harness).
# records: every record leaves in the cycle after its descriptor is popped, never before a
#   descriptor was taken, and the k-th record carries the Alloc-ID and frame of the k-th
#   descriptor taken. Bounded, depth 20. The cover task reaches a full descriptor queue at step
#   5, a record after the queue has wrapped at step 13 and the record of a received allocation at
#   step 17, so a wrapped queue and the records of received bursts fall inside the bound.
# cover: a record behind two others, a received allocation's record, a full descriptor queue and a
#   record after the queue has wrapped are reachable.

[tasks]
records
cover

[options]
records: mode bmc
records: depth 20
cover: mode cover
cover: depth 20

[engines]
records: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS olv_gf_table_pkg.sv olv_gf_pkg.sv olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_usrx_fifo.sv olv_bch_hec.sv olv_usrx_burst.sv olv_rs_buf.sv olv_usrx_fs_header.sv olv_usrx_fs_bip.sv olv_usrx_fs_ploam.sv olv_usrx_fs.sv record_formal.sv --top record_formal
prep -top record_formal

[files]
../../../../rtl/usrx/olv_gf_table_pkg.sv
../../../../rtl/usrx/olv_gf_pkg.sv
../../../../rtl/usrx/olv_usrx_pkg.sv
../../../../rtl/macros/fakeregfile_128x64.sv
../../../../rtl/olv_ram_1r1w.sv
../../../../rtl/usrx/olv_usrx_fifo.sv
../../../../rtl/usrx/olv_bch_hec.sv
../../../../rtl/usrx/olv_usrx_burst.sv
../../../../rtl/usrx/olv_rs_buf.sv
../../../../rtl/usrx/olv_usrx_fs_header.sv
../../../../rtl/usrx/olv_usrx_fs_bip.sv
../../../../rtl/usrx/olv_usrx_fs_ploam.sv
../../../../rtl/usrx/olv_usrx_fs.sv
record_formal.sv
