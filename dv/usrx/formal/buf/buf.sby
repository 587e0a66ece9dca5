# Delay buffer at 16 words and a ring of two stacks, fed a legal word stream with FEC codewords
# of up to 4 data words, searches done 1 to 16 cycles after a complete codeword's last word and at
# most 2 parser stalls per burst. A codeword closed by a cut gets no search and leaves raw.
#
# Bounds. From reset, the first FEC codeword's data words arrive by step 4 and its last parity
# word at step 12. Its search is done at the latest 16 cycles later (step 29), its four words are
# read in steps 30 to 33 and reach the output two cycles later, and two parser stalls let the last
# one leave by step 37. Depth 38 therefore holds the longest codeword of this stream with its
# worst stall. The ring first wraps after 16 stored words, near step 20.
#
# space: the occupancy counts exactly the unread words, a write never lands on an unread word, a
#   read always takes one and never shares the row being written, and the descriptor and output
#   FIFOs never overflow. Bounded, depth 20: each further step roughly doubled the time, so this
#   bound falls short of the 38 above. PDR gave no answer within 15 minutes of CPU time.
# head: pop only while done with a valid top, free only while done, never both, and the top
#   pattern is XORed into exactly the word whose index it names, which is then popped or freed.
#   Bounded, depth 38.
# order: any one stored word or cut marker leaves in its own place, each exactly once, with the
#   data it came in with XORed with the pattern of the stack entry that names its index, and with
#   the flags of its codeword. Bounded, depth 17, also short of the 38 above.
# cover: a free that drops entries, a FEC codeword leaving, a cut marker leaving, the ring
#   wrapping and a row conflict, all within 19 steps.

[tasks]
space
head
order
cover

[options]
space: mode bmc
space: depth 20
head: mode bmc
head: depth 38
order: mode bmc
order: depth 17
cover: mode cover
cover: depth 19

[engines]
space: abc bmc3
head: abc bmc3
order: abc bmc3
cover: smtbmc yices

[script]
space: read_slang -D SYNTHESIS -G SpaceChecks=1 olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_usrx_fifo.sv olv_rs_buf.sv buf_formal.sv --top buf_formal
head: read_slang -D SYNTHESIS -G HeadChecks=1 olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_usrx_fifo.sv olv_rs_buf.sv buf_formal.sv --top buf_formal
order: read_slang -D SYNTHESIS -G OrderChecks=1 olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_usrx_fifo.sv olv_rs_buf.sv buf_formal.sv --top buf_formal
cover: read_slang -D SYNTHESIS -G Covers=1 olv_usrx_pkg.sv fakeregfile_128x64.sv olv_ram_1r1w.sv olv_usrx_fifo.sv olv_rs_buf.sv buf_formal.sv --top buf_formal
prep -top buf_formal

[files]
../../../../rtl/usrx/olv_usrx_pkg.sv
../../../../rtl/macros/fakeregfile_128x64.sv
../../../../rtl/olv_ram_1r1w.sv
../../../../rtl/usrx/olv_usrx_fifo.sv
../../../../rtl/usrx/olv_rs_buf.sv
buf_formal.sv
