# Delay buffer at 16 words and a ring of two stacks, fed a legal word stream with FEC codewords
# of up to 4 data words, searches done 1 to 16 cycles after a complete codeword's last word and at
# most 2 parser stalls per burst. A codeword closed by a cut gets no search and leaves raw.
# space: the occupancy counts exactly the unread words, a write never lands on an unread word, a
#   read always takes one and never shares the row being written, and the descriptor and output
#   FIFOs never overflow. Run unbounded by abc pdr, which does not yet close within 5 minutes.
# head: pop only while done with a valid top, free only while done, never both, and the top
#   pattern is XORed into exactly the word whose index it names, which is then popped or freed.
#   Run unbounded by abc pdr, which does not yet close within 5 minutes.
# order: any one stored word or cut marker leaves in its own place, each exactly once, with the
#   data it came in with XORed with the pattern of the stack entry that names its index, and with
#   the flags of its codeword. Bounded, depth 17.
# cover: pops under a stall, a free that drops entries, a search done in the cycle after a free,
#   the ring wrapping, a row conflict and a buffer nearly full.

[tasks]
space
head
order
cover

[options]
space: mode prove
head: mode prove
order: mode bmc
order: depth 17
cover: mode cover
cover: depth 20

[engines]
space: abc pdr
head: abc pdr
order: abc bmc3
cover: smtbmc yices

[script]
space: read_slang -D SYNTHESIS -G SpaceChecks=1 olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_rs_buf.sv buf_formal.sv --top buf_formal
head: read_slang -D SYNTHESIS -G HeadChecks=1 olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_rs_buf.sv buf_formal.sv --top buf_formal
order: read_slang -D SYNTHESIS -G OrderChecks=1 olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_rs_buf.sv buf_formal.sv --top buf_formal
cover: read_slang -D SYNTHESIS -G Covers=1 olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_rs_buf.sv buf_formal.sv --top buf_formal
prep -top buf_formal

[files]
../../../../rtl/usrx/olv_usrx_pkg.sv
../../../../rtl/macros/fakeregfile_128x64.sv
../../../../rtl/olv_ram_1r1w.sv
../../../../rtl/usrx/olv_rs_buf.sv
buf_formal.sv
