Upstream burst receiver design review
=====================================

The plan of the receiver was reviewed before any RTL was written, with only the requirements and
the plan at hand, by working concrete cases through it. The microarchitecture that
came out of it (the burst summaries, the token stream to the parser, the beat stream to the
delineation) got a second review of the same kind once it was written down. The table keeps every
case that held against the design at the time, then the faults that the tests found where two
units meet. The fix is in the specification and the RTL, and the last column names the test that
covers it. Top-level tests run with ``make test BLOCK=usrx VARIANT=usrx TEST=<name>``, unit tests
are listed in the block's section of ``dv/regress.list``.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Inside a long burst, full codewords arrive every 62 cycles. A search stage that takes 16
       cycles plus the codeword's length falls behind by a few cycles per codeword, so the delay
       buffer grows without bound and unread words are overwritten.
     - high
     - Every stage takes at most L cycles for an L-word codeword with no bubble between
       codewords. The search covers eight positions a cycle (31 cycles for a full codeword).
     - ``review_u1`` (10,602 words of full codewords, every one in error), buffer occupancy
       assertions
   * - One error stack serves the codeword being read out and the next one being searched. An
       entry for a late parity word of codeword n+1 lands on top before codeword n's readout
       reaches its own early error, which then leaves uncorrected, and n's entry later corrupts
       n+1.
     - high
     - A stack per codeword between search and readout, from a ring that is freed as each
       codeword is read out.
     - ``review_u2``, search unit test (ring), buffer unit test
   * - Descriptors and PHY events paired by order alone. A reset during a burst empties the
       queue, the scheduler then pushes the next frame's bursts, and from then on every burst
       pairs with the wrong descriptors. A full queue does the same.
     - high
     - Descriptors and events carry frame and StartTime. Older descriptors are retired with empty
       records and older events are dropped. Frame numbers compare modulo 2^16 over half their
       range.
     - ``review_u3``, ``key_compare``, ``reset_mid_burst``, ``desc_full``, burst unit test (wrap)
   * - A full codeword, a 9-word last codeword 9 cycles later, then minimum bursts 17 cycles
       apart. With a slow search the syndrome buffers fill and a set is overwritten.
     - high
     - Search at eight positions a cycle, a solver that takes a codeword every 16 cycles, and an
       assertion on every queue between the stages.
     - ``review_u4``, syndrome unit test (worst mix)
   * - A received word whose syndromes are S0 = 1 and S1 to S31 = 0 gives the locator 1: no root
       and degree 0, so the codeword passes as clean with 8 damaged data words. Random sparse
       syndromes pass wrongly in about half the cases.
     - high
     - The solver hands the length of its register, (32 - k) / 2, to the search, which fails a
       codeword whose locator degree differs from it.
     - ``review_nocodeword``, solver unit test (length against the reference)
   * - Codewords closed by a cut still went through the 16-cycle solver. Three bursts 7 cycles
       apart, each cut after one word, overflow the syndrome output and the buffer's records
       fall out of step with the search.
     - high
     - A codeword closed by a cut skips the solver and leaves the buffer raw, flagged and
       without a stack.
     - ``review_cut_train``, syndrome and buffer unit tests
   * - A burst of one codeword with 19 zero-grant allocations stalls the parser for 19 cycles,
       while minimum bursts follow 16 cycles apart. Four stacks are all held, the solver stops and
       the syndrome output overflows.
     - high
     - Eight stacks, and the solver keeps an output register so the array can start the next
       codeword while the search is busy.
     - ``review_stall_ring``
   * - 32 descriptors of one burst fill the descriptor queue, so the starts that follow are
       undescribed, and each of them made a token. The 17th token overflowed the token queue
       before the parser had finished the burst.
     - high
     - An undescribed event that retires nothing makes no token, so every token owns a held
       descriptor. The token queue is as deep as the descriptor queue.
     - ``review_token_storm``, burst unit test (undescribed storm)
   * - The throughput promise held while descriptors wait behind the decoder and fill the
       queue, so a burst whose descriptors could not be pushed would be lost.
     - medium
     - The specification states that the descriptors of bursts still in the decoder count
       against the queue, and that a burst without descriptors is undescribed.
     - ``desc_full``
   * - A cut inside the parity of the last codeword comes after the trailer. The rules for BIP
       contradicted each other.
     - medium
     - A truncated burst reports BIP 0.
     - ``review_bip_cut``
   * - An ONU mismatch in a truncated burst could report either outcome.
     - medium
     - A header error (HEC failure or ONU mismatch) wins over truncation.
     - ``review_mismatch_cut``
   * - A cut inside or right after an XGEM header, and the counting of a PLOAMu message cut
       short, were not specified.
     - medium
     - The specification gives each outcome: a lone header word is dropped, a frame cut after
       its header is one beat with start, end and error, and each PLOAMu message is counted once
       when it ends.
     - ``truncated``, ``ploam_cut``, delineation unit test (cut)
   * - The window read of a per-ONU counter could be served ahead of an update that was queued
       before it.
     - low
     - The window read is queued behind every update of an earlier report.
     - ``onu_live``, control unit test (onu)
   * - No bound on a burst's length, so the report's counts could wrap.
     - low
     - A burst's GrantSizes add up to at most 38,880 words.
     - specification only
   * - The delineation could not know an allocation's length before its end, so a frame that
       overran the allocation was passed on and its length check fired on every burst.
     - high
     - The first payload beat of an allocation carries its payload length.
     - ``pli_overrun``, delineation unit test
   * - From a random start state, the reset-state checks of the PLOAMu port fired at the first
       clock edge, before the reset had been applied.
     - low
     - The checks wait for the first edge in reset.
     - ``random`` seed 5 and ``random_short`` seed 4 with ``+random_init``
   * - Descriptors were released when their allocation was parsed, a few cycles before the
       record, so more than ``desc_depth`` descriptors could be without a record.
     - low
     - The specification states when a descriptor is released (at most 8 cycles before its
       record).
     - ``desc_full``
   * - ``desc_ready`` rose one cycle after the other ports at the end of reset.
     - low
     - It follows the synchronized reset directly.
     - ``reset_first_cycle``
   * - A lost event for a key that no burst describes, in cycle E, sets IRQ_STATUS bit 3 and
       raises ``irq`` in cycle E + 3, where the specification set the cause in cycle E + 1. The
       delay lies between the burst unit's event matching and the control unit's causes.
     - low
     - The specification gives the matching stage's latency: an undescribed ``phy_start`` or
       ``phy_lost`` in cycle t sets bit 3 in cycle t + 3.
     - ``race_irq_undescribed``
   * - A lone excess word in cycle E: a COUNTER[5] read with its access phase in cycle E + 4
       returns the old count, one in E + 5 the new one, a cycle past the specification's bound.
       The delay lies between the burst unit, which finds excess words, and the control unit's
       counters.
     - low
     - The specification bounds events at the input (undescribed events and excess words) at
       five cycles before a read sees them.
     - ``race_excess_words``, ``race_counter_clear``
   * - A burst of more allocations than the descriptor queue holds (40 with a queue of 32, as the
       allocator puts every T-CONT of an ONU in one burst). The queue fills with its descriptors,
       which are popped only when parsed, and the burst is waiting only once its last descriptor
       is pushed. ``desc_ready`` stays low for good and every later event is undescribed.
     - high
     - Such a burst is dropped when its ``desc_depth``-th descriptor arrives without
       ``desc_last``. Its descriptors are retired by tokens of the burst unit's own, with empty
       records and a missed report, and counted in LONG_BURSTS.
     - ``long_burst``, ``long_burst_fec``, ``long_burst_random``, ``long_burst_corners``, burst
       unit test (long)
