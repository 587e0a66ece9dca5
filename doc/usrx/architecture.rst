Upstream burst receiver microarchitecture
=========================================

The receiver is a straight pipeline with one place where it can hold data: the delay buffer in
front of the parser. Everything ahead of the buffer runs at line rate with no backpressure,
because the PHY cannot be stopped. Everything behind it may stall for a cycle at a time, and the
buffer absorbs that.

::

    descriptors          PHY words, start and lost events
         |                           |
         v                           v
   +-----------------------------------------+
   | olv_usrx_burst                          |
   | descriptor FIFO, burst summaries,       |
   | event matching, codeword segmentation   |
   +--+----------------+------------------+--+
      | tokens,        | word stream      |
      | descriptors    |                  |
      |         +------v-----+     +------v------+
      |         | olv_rs_syn |     | olv_rs_buf  |
      |         +------+-----+     | 1R1W RAM,   |
      |                |           | release,    |
      |         +------v-----+     | correction  |
      |         | olv_rs_kes |     +--^-------+--+
      |         +------+-----+        | head   | corrected words
      |                |              |        |
      |         +------v--------------+-+      |
      |         | olv_rs_chien          |      |
      |         | search, Forney, ring  |      |
      |         +-----------------------+      |
      |                                        |
   +--v----------------------------------------v--+
   | olv_usrx_fs: header, PLOAMu, DBRu, BIP       +----> PLOAMu
   +-----------------------+----------------------+
                           | beats
   +-----------------------v----------------------+
   | olv_usrx_xgem: delineation, records, reports +----> XGEM frames, status records, reports
   +-----------------------+----------------------+
                           |
   +-----------------------v----------------------+
   | olv_usrx_ctl: APB, counters, per-ONU RAM     +----> APB, irq
   +----------------------------------------------+

Burst unit
----------

Descriptors go into one FIFO of ``desc_depth`` entries and stay there until the parser has
written their status records. While they are pushed we also build a summary of each burst (its
key, FEC and PLOAMu flags, its number of data words and its number of descriptors) and push it
into a small queue of ``burst_depth`` summaries when the last descriptor arrives. Matching only
looks at the summaries: the event's key is compared with every waiting summary at once, the
leading run of older summaries is dropped together with the matched one, and one token goes to
the parser saying how many descriptors to retire first and what happened to the event's own
burst. Keeping the summaries apart from the descriptors lets an event retire any number of old
bursts in one cycle, while the parser works through their descriptors later at its own pace.

A burst can have more descriptors than the FIFO holds, and such a burst would never be parsed,
because only its last descriptor makes it a waiting burst. We count the descriptors of the open
burst, and when its ``desc_depth``-th one is pushed without ``desc_last`` we drop it. At that
moment the FIFO holds nothing but this burst, so every older burst already has its token and the
burst unit can hand the parser a token of its own straight away: an undescribed token that
retires the ``desc_depth`` held descriptors. Each later descriptor of the burst is pushed with a
token that retires just that one, and the burst never leaves a summary. The parser treats these
like missed descriptors, so they get empty records and the last one a missed report, and the
queue frees up without waiting for any event. No event can push a token in the same cycle,
because no summary is waiting while a burst is being dropped. Each drop token still owns a held
descriptor, so the token FIFO keeps its bound. The drop is counted in LONG_BURSTS.

The descriptor and token queues, like the delay buffer's codeword records, are instances of the
block's one FIFO (``olv_usrx_fifo``). It keeps up to 4,096 bits in flip-flops, where a push is at
the head in the next cycle. A larger FIFO goes into the 1R1W RAM wrapper and prefetches its oldest
entries into a four-entry output queue, so its head is still a register, but a push then takes
four cycles to reach the head (five when the entry shares a RAM row with the one being read). At
the shipped sizes every queue of the block fits in flip-flops.

The word path counts the matched burst down from its line length and cuts it into codewords of
54 data and 8 parity words, with a shortened last codeword. Without FEC the same counters cut
54-word segments, so the buffer can release long unprotected bursts piece by piece. When an
event cuts a burst short we need one extra beat to close it. The word path runs one register
behind the input so that this marker can take the slot of the idle cycle that always precedes a
start.

Decoder
-------

The syndrome unit runs Horner's rule over four bytes a cycle for the 32 syndromes, with constant
multipliers only. A finished set waits in an output register while the next codeword
accumulates.

The solver is the reformulated inversionless Berlekamp-Massey array of 49 processing elements,
unrolled to two iterations a cycle, so a codeword takes 16 cycles and the next one can follow at
once. The array gives the locator and an evaluator that is the part of the locator times the
syndrome polynomial from degree 32 up, so the Forney value at position ``p`` (``X`` is alpha to
the ``p``) is ``X^-32 * Omega(X^-1) / Lambda_odd(X^-1)``. Lambda_odd is the odd part of the locator,
which the search needs anyway for the derivative.

The search walks the positions from degree 0 upward, eight a cycle, so a full codeword takes 31
cycles, half its arrival time. Evaluation registers step by a constant power of alpha per cycle.
The ``X^-32`` factor is folded into the evaluator's registers, which step by alpha to the
``-8(32+i)``, so at a root the Forney value takes one table inverse and one general multiply. The
bytes of one word are merged into one 32-bit pattern. Because the walk starts at the end of the codeword,
patterns come out in descending word order and go on a stack, whose top is then the next word to
correct at readout. Each codeword between search and readout owns one stack from a ring of
``ring_depth``. Sharing one stack between the codeword being read and the one being searched
would let the second one's entries land on top of the first one's, which is the fault the design
review found. A codeword fails when its root count differs from the locator's degree, when that degree
differs from the length of the solver's register, or when the odd part vanishes at a root. The
length check matters for received words far from any codeword: syndromes S0 = 1 and S1 to S31 = 0,
for example, leave the locator at 1, which has no roots and degree 0 but a register length of 1.
Roots in the zero padding of a shortened codeword are never searched, so they show up as a count
mismatch. A codeword closed by a cut never reaches the solver. The buffer passes it on as it was
received, flagged as damaged.

The delay buffer writes every data word as it arrives into a 1R1W RAM (two fakeregfile macros of
128 rows by 64 bits, two words a row) and keeps a FIFO of codeword records, one per codeword or
FEC-off segment and one for a cut that falls between two of them. It releases the oldest codeword
when its search is done, reads it out at one word a cycle, XORs in the top pattern when the word
index matches and pops, and frees the stack at the end. Unprotected
segments are released as they are written, in the same order.

Parser and delineation
----------------------

The parser consumes one token at a time: first the retired descriptors, each of which becomes an
empty record (and a missed report at the end of its burst), then the event's own burst. For a
received burst it walks the corrected words with the burst's descriptors. The parser's state
machine (``olv_usrx_fs``) has three parts of its own. The words enter through
``olv_usrx_fs_header``, where the header goes through the 32-bit HEC decoder and every word is
delayed by the decoder's three cycles, so the decode arrives with the header word. A five-entry
word FIFO behind the delay turns the parser's stalls into ``data_ready``. PLOAMu messages go into
a store-and-forward FIFO of whole messages (``olv_usrx_fs_ploam``). ``olv_usrx_fs_bip`` keeps
the BIP sum and the codeword counts of the burst, which the trailer closes. DBRu words are
checked against their CRC-8 in the state machine. Payload words go on to the delineation as beats, with
the record of each allocation on its last beat and the report of the burst on its last beat.
Beats that have no word under them (empty records, the end of a cut allocation) stall the buffer
for a cycle.

XGEM headers can follow each other every two words, and where the next one starts depends on the
PLI of the one before. Rather than wait for each header's decode, we decode every pair of
consecutive payload words of an allocation in a fully pipelined 64-bit HEC decoder and delay the
beats by the decoder's latency. The delineation state machine, which sits after the delay, then
only picks the decoded candidate at the position where it expects a header. The same unit counts
the received words of each allocation, fills in the record and the report, and drives the frame
port.

Control unit
------------

The APB registers, the 20 global counters and the interrupt logic are flip-flops. The per-ONU
counters sit in one single-port RAM of 256 entries of four 32-bit counters. A valid bit per ONU,
cleared by reset, makes an entry that has not been written since read as zero, so no clearing
sweep is needed after reset. Each report of a received burst becomes one read-modify-write, and
an ONU_SEL write becomes one read, in turn with the updates, into the window registers.

Rates and queue sizes
---------------------

The worst input for the decoder is a full codeword followed 9 cycles later by a 9-word last
codeword and then by minimum bursts every 16 cycles, with every codeword in error. A minimum FEC
burst has two data words (header and trailer of a burst whose one allocation has no words), so it
is 10 words on the line plus the 6-cycle gap. The solver takes a codeword every 16 cycles, so
behind the two close codewords it stays a fixed few cycles late without falling further behind,
and the syndrome unit's single output register is enough. The solver's own output register lets
the array start the next codeword while the search is still busy with a full one. The search needs at most ``ceil(L/2)`` cycles plus a few
of pipeline, which is less than the arrival time of every codeword of 9 words or more.

A full codeword stays in the buffer for its 62 arrival cycles, 16 to 18 cycles of solving, 31 of
searching and 54 of readout, so the buffer's steady occupancy within a long burst is well below
its 512 words. A parser stall lasts one cycle per beat without a word, and those are bounded by
the descriptors of one event (``desc_depth``). Such stalls hold stacks longer: a burst of one
codeword with 19 zero-grant allocations, followed by minimum bursts, keeps five to six stacks busy,
so the ring has eight. An undescribed event that retires nothing makes no token, so every token
owns at least one held descriptor and the token queue needs no more entries than the descriptor
queue.

The codeword-record FIFO of the delay buffer is sized by counting owners rather than by timing.
Only a matched burst leaves records (an undescribed start drops its words), and a matched burst
holds at least one descriptor until the parser has taken its last allocation. Once the parser
has seen a burst's last word, all its records have left, because a record leaves as its last
word is read. So the bursts with records in the buffer are the one being parsed plus at most
``desc_depth`` others. Each of them has at most one record shorter than a full codeword: its
last codeword or segment, or the one closed by a cut, or a lone cut marker. The full records
other than the oldest still hold all their 54 data words, so there are at most
``buf_depth / 54 + 1`` of them. The FIFO therefore has ``desc_depth + 1 + buf_depth / 54 + 1``
entries (``usrx_record_depth`` in the package). At the shipped sizes that is 32 + 1 + 9 + 1 =
43 records of 10 bits, and 19 in the small test build (``desc_depth`` 8). Parser stalls and the
credits of the buffer's output only change how long records wait, a full PLOAMu FIFO stalls
nothing because its messages are dropped, and bursts cut after one word every seven cycles make
records fastest, but none of these adds an owner. The buffer on its own has no such limit. Its
unit test holds ``data_ready`` low and fills it with short bursts, so the bound holds there only
because that test stops short of it.

The FIFO itself is rounded up to the next power of two (64 entries, 32 in the small build), and
an assertion in ``olv_rs_buf`` holds the count to the derived bound. At 43 entries the pointers
wrap through a compare, and the equivalence checker then found no relation between the netlist's
pointer registers and the RTL's, while at 64 it proved the netlist in about two minutes
(``make equiv BLOCK=usrx``).

Every queue carries an assertion that it never overflows, and the top-level tests run the review
cases (a burst of at least 3,500 words of full codewords in error, and the full, short, minimum
sequence above) with those assertions on.
