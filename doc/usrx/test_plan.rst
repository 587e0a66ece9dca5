Upstream burst receiver test plan
=================================

The receiver is checked at the top level by one class-based testbench (``dv/usrx/tb``) and, for
the hardest units, by unit testbenches of their own. This plan covers the top level. Its tests
are written from the interface specification alone, and the RTL is seen only at its ports, apart
from the delay buffer's two high-water marks, which the review tests read and report.

Testbench
---------

A test builds its stimulus as a list of plans. A plan is one FS burst: its descriptors, its data
words as built by the testbench's own encoders (HEC, CRC-8, BIP-32 and RS(248,216)), the faults
put into its content before sealing and into its line words after, and how it meets the line (its
event, its gap, a cut, excess words, holes, descriptors pushed late). Two drivers push the
descriptors and play the line, and the line waits for the descriptors unless a plan says
otherwise.

A monitor takes every output transfer and the inputs of every cycle. The transaction-level model
(``olv_usrx_model_pkg``) steps once per cycle on the inputs and predicts every status record,
report, XGEM beat, PLOAMu message, global and per-ONU counter and interrupt cause. The scoreboard
compares each output in order as it comes, and a test ends by draining the outputs and reading
every counter and IRQ_STATUS. Expected values come only from the model, which has its own RS
decoder and HEC decoder.

The same testbench builds at two sizes:

================ ============================================================================
File list        Configuration
================ ============================================================================
``tb.f``         the shipped configuration
``tb_small.f``   8 descriptors, 2 complete bursts, 8 tokens, 2 PLOAMu messages, 4 decoded
                 codewords, 16 ONUs and 12-bit counters, so that queues fill and counters
                 saturate within a test
================ ============================================================================

The tests run with ``make test BLOCK=usrx VARIANT=usrx TEST=<name> SEED=<n>``, and the
receiver's section of ``dv/regress.list`` names every test, seed and size of the regression. A line
marked ``known:`` is a failing test kept in the suite, and the known issues of the receiver give
its reason.

Functional coverage
-------------------

The cover points are covergroups of the top-level testbench module, sampled only from the monitor
and the model, never from signals inside the RTL. The error counts of a codeword or a header are
the differences between what was put on the line and what was sealed, counted for each codeword
that the model decodes and each header that it decodes. The simulator that runs the covergroups
for coverage ignores ``binsof`` and reports no coverage figure to the testbench, so every bin is a
plain value or range, every cross is a plain cross of two coverpoints, and a value that falls in
no bin of a coverpoint (a codeword without errors in ``error_class``) is simply not counted there.
``make coverage BLOCK=usrx`` reads the bins from the coverage data files and fails when a bin of
the table below has no hit.

The table gives every covergroup, coverpoint and bin, and the directed tests that hit each bin
in the regression. The random tests (``random`` and ``random_short`` at both sizes) also hit every
bin except the reset phases, lost events for keys nobody described, cuts by lost events, long
runs of minimum bursts and bursts longer than the descriptor queue, so they are not named in the
table.

``cg_codeword`` is sampled for every codeword the model decodes whole, with its number of symbol
errors and where they lie (data symbols only, or parity symbols only). ``cg_last_codeword`` is
sampled for the last codeword of a burst that was received whole, with its data words. On the
line, the ``one_word`` class is 9 words (one data word after full codewords), ``minimum_burst`` is
the 10 words of the shortest FS burst (a header and a trailer), and ``full`` is 62 words.

``cg_burst`` is sampled for every report the model predicts, with the burst's FEC bit.
``cg_phy_event`` is sampled for every event the model takes, and its ``cut_by`` coverpoint counts
an event that ended a burst in progress, by the event's kind.

``cg_long_burst`` is sampled for every burst of more than ``desc_depth`` descriptors that the
model drops and whose event it sees, with the descriptors beyond ``desc_depth``, where the event
fell (before the ``desc_depth``-th descriptor was taken, before the last one, or after it) and
whether it was a lost event.

``cg_hec`` is sampled for every FS and XGEM header that the model decodes, with the number of bits
in which it differs from the header as built and the decoder's result (failed, or the bits
corrected). ``cg_xgem_frame`` is sampled for every frame that delineation passes on or consumes as
idle. A frame touches a failed codeword when any of its received words came from one.

``cg_ploam`` is sampled for every message at its end: stored, with the cycles its words waited for
``pl_ready``, dropped by a full FIFO as the scoreboard finds it, or dropped because the burst was
cut inside it. ``cg_line_gap`` is sampled at every start, with the idle cycles before it and the
length of the run it continues of minimum bursts (11 line words or fewer), each started after the
minimum gap of 6 idle cycles. ``cg_reset`` is sampled at every reset after the receiver has
started, with what the model still had in flight.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Coverpoint or cross
     - Bins
     - Directed tests that hit them
   * - ``cg_codeword.symbol_errors``
     - ``none`` (0), ``one``, ``eight``, ``fifteen``, ``sixteen``, ``beyond`` (17 to 248)
     - ``cover_corners`` (every class); ``cw_failed`` (``sixteen``, ``beyond``); most tests
       (``none``)
   * - ``cg_codeword.error_class``
     - ``one``, ``eight``, ``fifteen``, ``sixteen``, ``beyond``
     - ``cover_corners``
   * - ``cg_codeword.error_region``
     - ``data``, ``parity``
     - ``cover_corners``, ``cw_failed``, ``review_u2``
   * - ``cg_codeword.class_x_region``
     - the 10 pairs of ``error_class`` and ``error_region``
     - ``cover_corners``; ``cw_failed`` (``sixteen`` and ``beyond``)
   * - ``cg_last_codeword.data_words``
     - ``one_word`` (1), ``minimum_burst`` (2), ``middle`` (3 to 53), ``full`` (54)
     - ``cover_corners``; ``review_u4`` (``one_word``); ``short_remainder`` (``minimum_burst``);
       ``review_u1`` (``full``)
   * - ``cg_burst.fec``
     - ``off``, ``on``
     - most tests
   * - ``cg_burst.outcome``
     - ``ok``, ``header_fail``, ``onu_mismatch``, ``truncated``, ``lost``, ``missed``
     - ``fs_hec``, ``onu_mismatch``, ``truncated``, ``lost``, ``missed``
   * - ``cg_burst.fec_x_outcome``
     - the 12 pairs of ``fec`` and ``outcome``
     - the tests above, which alternate FEC; ``key_compare`` (``off_x_header_fail``)
   * - ``cg_phy_event.kind``
     - ``matched_start``, ``matched_lost``, ``undescribed_start``, ``undescribed_lost``
     - ``lost``, ``undescribed``, ``truncated``
   * - ``cg_phy_event.cut_by``
     - the same four kinds
     - ``truncated`` (``matched_start``, ``undescribed_start``, ``undescribed_lost``),
       ``cover_corners`` (``matched_lost``)
   * - ``cg_long_burst.extra``
     - ``one`` (1), ``within_depth`` (2 to ``desc_depth``), ``beyond_depth`` (more)
     - ``long_burst`` (``within_depth``), ``long_burst_random``
   * - ``cg_long_burst.event_order``
     - ``before_drop``, ``before_last``, ``after_last``
     - ``long_burst_random``
   * - ``cg_long_burst.event_kind``
     - ``start``, ``lost``
     - ``long_burst`` (``start``), ``long_burst_random``
   * - ``cg_hec.width``
     - ``fs``, ``xgem``
     - most tests
   * - ``cg_hec.flips``
     - ``none``, ``one``, ``two``, ``three``
     - ``fs_hec``, ``xgem_hec``
   * - ``cg_hec.decoded``
     - ``failed``, ``clean``, ``one``, ``two``
     - ``fs_hec``, ``xgem_hec``
   * - ``cg_hec.width_x_flips``
     - the 8 pairs of ``width`` and ``flips``
     - ``fs_hec``, ``xgem_hec``
   * - ``cg_xgem_frame.kind``
     - ``user``, ``idle``
     - ``idle_frames`` and most tests
   * - ``cg_xgem_frame.codewords``
     - ``one``, ``several``
     - ``clean_fec``, ``review_u1`` and most tests with FEC
   * - ``cg_xgem_frame.failed_codeword``
     - ``clean``, ``touched``
     - ``cw_failed``, ``cover_corners``, ``review_u2``
   * - ``cg_xgem_frame.ending``
     - ``whole``, ``cut``
     - ``truncated``, ``cover_corners``, ``reset_mid_burst``
   * - ``cg_ploam.fate``
     - ``stored``, ``dropped_full``, ``dropped_cut``
     - ``ploam_full`` (``dropped_full``), ``ploam_cut`` and ``truncated`` (``dropped_cut``)
   * - ``cg_ploam.backpressure``
     - ``none`` (0), ``stalled`` (1 or more)
     - ``ploam_full``, ``reset_mid_traffic``
   * - ``cg_line_gap.gap``
     - ``minimum`` (6), ``near`` (7 to 12), ``wide`` (13 or more)
     - most tests
   * - ``cg_line_gap.minimum_run``
     - ``single`` (1), ``short_run`` (2 to 15), ``long_run`` (16 or more)
     - ``review_stall_ring`` (``short_run``), ``review_u4`` and ``review_token_storm``
       (``long_run``)
   * - ``cg_reset.phase``
     - ``idle``, ``draining`` (outputs due, line idle), ``receiving``
     - ``reset_first_cycle`` and ``overlong`` (``idle``), ``cover_corners`` (``draining``),
       ``reset_mid_burst`` and ``reset_mid_traffic`` (``receiving``)

Counter and interrupt races
---------------------------

The race tests place an event and a register access on chosen clock edges, with the receiver
idle around them, and repeat the pair with the access moved one cycle at a time. Between runs
every counter and cause is cleared on both sides, so that the model stays exact for the end of
the test.

The specification fixes the interrupt side exactly. A cause is raised in the cycle of its report,
or two cycles after an undescribed ``phy_start`` or ``phy_lost``, and reads 1 from the next cycle.
``irq`` follows IRQ_STATUS in the same cycle, and a W1C write in the cycle that raises a cause
leaves it set. ``race_irq_clear``
and ``race_irq_undescribed`` find the first cycle of ``irq`` after a report (lost burst) and after
an undescribed lost event and start, check it against the specification, and then sweep a W1C
write from two cycles before to two cycles after the edge at which the specification sets the
cause. We take a write to act at the end of its access phase, as APB has it.

A CTRL clear is also fixed exactly. It drops every counter event raised in its access-phase
cycle or before and keeps every later one. A report or status record raises its counts in the
cycle of its transfer, an undescribed event two cycles after its ``phy_start`` or ``phy_lost``,
an excess word three cycles after the word and a long burst one cycle after its
``desc_depth``-th descriptor is taken. ``race_counter_clear`` and ``race_excess_words`` find the
transfer cycles of each stimulus, sweep a clear from three cycles before to three cycles after
the cycle in which the event is raised, and check the counter after each clear against that rule
and against the model:

==================== ================================== ==================================
Counter              Stimulus                           Event raised
==================== ================================== ==================================
UNDESCRIBED          lost event and one-word start for  2 cycles after the event
                     a key nobody described
EXCESS_WORDS         one word between bursts            3 cycles after the word
LOST                 lost event of a described burst    at the report
CRC_FAILURES         received burst whose one           at the status record
                     allocation is a DBRu word with a
                     wrong CRC-8
BURSTS               the same burst                     at the report
LONG_BURSTS          ``desc_depth``-th descriptor of a  1 cycle after it is taken
                     burst of ``desc_depth`` + 1
==================== ================================== ==================================

Reads are given only as a bound, so the same tests sweep a read over the cycles after the event
and check that it changes from the old count to the new one once, never in or before the cycle in
which the event is raised, and no later than four cycles after an output transfer or five after
an undescribed event, excess word or long burst. The HEC, delineation and PLOAMu counts are
bounded as well, between the burst's start word and its report. ``race_counter_clear`` sweeps a
clear from two cycles before the start word to one cycle after the report, for HEC_FAILED and
DELINEATION_LOSSES with a burst whose first XGEM header fails its HEC and for PLOAM_RECEIVED with
a burst that carries a PLOAMu message. The count must keep the event for a clear before the start
word, lose it for one at or after the report, and change outcome once in between. The model
counts these events when it predicts them (a stored message when it is seen at the PLOAMu port),
so they are not compared with it in that window. The figures of the runs give the cycles found.

The model follows the same rule. It keeps each counter event with its cycle, or with its output
until the output is seen, and a clear keeps only the outputs still to come and the input events
raised later. Outputs of a burst still on the line can leave before the model predicts them, and
such an output seen before a clear is taken back from the count when it is predicted.
``race_counter_clear`` ends with that case: a clear after the fifth XGEM frame of a clean FEC burst
of 21 codewords, with its last word still to come. XGEM_FRAMES must then count exactly the frames
whose first beat comes after the clear, and every counter must match the model at the end.

Counter saturation runs on the small configuration, whose counters are 12 bits wide.
``counter_saturation`` drives EXCESS_WORDS, UNDESCRIBED, SYMBOLS and BIP_ERRORS past 4,095, and
the symbols and BIP counters of one ONU with them, checks every counter against the model, which
saturates at the configured width, adds events at saturation, and then checks a CTRL clear and a
per-ONU clear on read.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it does
   * - ``clean_fec``, ``clean_nofec``
     - random clean bursts with and without FEC
   * - ``lost``, ``missed``
     - lost events, and bursts whose event never comes
   * - ``undescribed``
     - undescribed starts and lost events, descriptors pushed after their event, and a last
       descriptor pushed in the cycle of its start
   * - ``truncated``
     - bursts cut at many points by a start, a lost event or an undescribed start, with and without
       FEC, some with holes in the line
   * - ``overlong``
     - excess words after bursts and before the first start after a reset
   * - ``fs_hec``, ``onu_mismatch``
     - FS headers with 0 to 3 flipped bits, and with another ONU-ID
   * - ``dbru_crc``, ``bip``
     - DBRu words with a wrong CRC-8, and trailers with BIP faults
   * - ``cw_failed``
     - codewords with 16 to 30 symbol errors, scattered and clustered, in data and parity
   * - ``xgem_hec``, ``pli_overrun``
     - XGEM headers with 1 to 3 flipped bits, and frames longer than their allocation
   * - ``short_remainder``
     - allocations of 0 to 4 words, and remainders of 0 and 1 word
   * - ``idle_frames``
     - idle frames, PLI 0, and another IDLE_PORT
   * - ``ploam_full``, ``ploam_cut``
     - ``pl_ready`` held low and then open 15% of the time, and messages cut before, inside and
       after their last word
   * - ``desc_full``
     - descriptors far ahead of a late line, with the queue full
   * - ``long_burst``, ``long_burst_fec``
     - one ordinary burst, then a burst of ``desc_depth`` + 8 allocations of 0 to 2 words on
       ONU 9 whose start comes 50 cycles after its ``desc_depth``-th descriptor is taken, then six
       ordinary bursts, one of exactly ``desc_depth`` allocations. The long burst must be dropped
       as the specification's section on bursts longer than the queue says, and each ordinary
       burst after it must be reported with outcome ok. The second test has FEC, DBRu words and a
       PLOAMu message in the long burst. The queue limits are checked strictly, and a descriptor
       offered and not taken for 20,000 cycles ends either test as a failure. Both run at both
       sizes.
   * - ``long_burst_random``
     - random clean traffic of 1 to ``desc_depth`` allocations a burst, in which one burst in eight
       has ``desc_depth`` + 1 to three times ``desc_depth`` allocations, with random FEC, DBRu and
       PLOAMu flags. The long bursts take turns in length and in when their start or lost event
       comes: before the ``desc_depth``-th descriptor is taken, just after it, or 100 to 200
       cycles after it. Every ordinary burst must be reported with outcome ok, and the queue
       limits are checked strictly. It runs at both sizes.
   * - ``long_burst_corners``
     - LONG_BURSTS read in the cycle in which a burst's ``desc_depth``-th descriptor is taken
       (the value before it) and five cycles later (the value after it), a reset after a burst is
       dropped and before its last descriptor (the descriptors offered after the reset are a burst
       of their own, which the whole burst's start matches), and a long burst sent while
       CTRL.enable is 0, which is still dropped while its start is ignored. It runs at both sizes.
   * - ``review_*``
     - the cases of the design review, each named in its table
   * - ``review_record_bound``
     - bursts of one descriptor 7 cycles apart, each cut after its header word, behind FEC bursts
       in error whose zero-grant allocations stall the parser, with lost events in the gaps,
       minimum bursts of seven zero-grant allocations mixed in and ``pl_ready`` held low. Besides
       the model's checks, it reads the high-water mark of the delay buffer's codeword-record
       FIFO, as ``review_u1`` reads the buffer's, and fails when it passes the architecture's
       bound (19 records in the small build, 43 at the shipped sizes). It runs at both sizes.
   * - ``random``, ``random_short``
     - random traffic with every fault, ``pl_ready`` in phases and descriptors pushed with gaps
   * - ``reset_mid_burst``, ``reset_mid_traffic``, ``reset_first_cycle``
     - resets in a long burst and in dense traffic, and a transfer on every port in the first
       cycle after reset
   * - ``regs``
     - every register, the interrupt line against the mask, and CTRL.enable
   * - ``counters_live``, ``onu_live``
     - counter and ONU window reads while traffic runs
   * - ``disable``, ``key_compare``, ``many_allocs``
     - CTRL.enable cleared in a burst, keys half a frame range apart and across the wrap, and
       bursts of 8 to 20 allocations
   * - ``latency``
     - the decoding latency of a full codeword
   * - ``cover_corners``
     - every codeword error class in data and in parity, last codewords of 1, 2 and 54 data words,
       bursts cut by the lost event of the next burst, and a reset while the decoder still holds a
       burst
   * - ``race_counter_clear``, ``race_excess_words``
     - reads and clears around an undescribed lost event and start, a lost burst's report, a
       received burst's record and report, a long burst's ``desc_depth``-th descriptor, a failed
       XGEM header, a stored PLOAMu message and a lone excess word, and a clear while a burst's
       frames leave, at both sizes
   * - ``race_irq_clear``, ``race_irq_undescribed``
     - the cycle of ``irq`` and the W1C race for a lost burst, and for an undescribed lost event
       and start, at both sizes
   * - ``counter_saturation``
     - counters at the limit of 12-bit counters, on the small configuration
