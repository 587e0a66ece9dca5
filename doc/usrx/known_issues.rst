Upstream burst receiver known issues
====================================

This list is for release 1.0 of the receiver. Each line is a missed or unmeasured target, or a
weakness found by a test, a proof or by reading, with its reason. Tests of the receiver's section
of the regression list that fail are marked there as known and named here. A figure that names a
test was measured by that test's line of the receiver's section, run alone with
``make test BLOCK=usrx VARIANT=<kind> TEST=<test> SEED=<seed>`` and the line's plusargs in
``ARGS``.

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - The equivalence proofs do not check clock and reset pins for pulses that the RTL lacks
     - With that check on, the checker pairs nothing with the reset synchronizer's output register
       and gives no answer, as for the allocator. ``dv/gate/reset_tree.py`` checks the clock and
       reset wiring in its place, but it does not trace the register files' ``rclk`` and ``wclk``
       pins; those were checked by hand on one routed netlist (each macro clock comes from ``clk``
       through pairs of inverters).
   * - The codeword-record FIFO holds 64 entries where the derived bound is 43
     - At 43 entries the equivalence checker found no relation between the netlist's pointer
       registers and the RTL's and gave no answer. The FIFO is rounded up to a power of two (about
       210 more flip-flops), and an assertion holds its count to the derived bound.
   * - The layout uses one timing view of the macros and a chosen route seed
     - The macros have a single Liberty view (0.7 V, 25 C) used at both corners, and the layout
       stops after detailed route (no GDS merge, no DRC deck beyond the router's). The register
       files' pins need the macro move of ``syn/usrx/macro_snap.tcl`` and detailed-route seed 2 to
       route without violations; seed 3 left 10 violations at the same pins.
   * - Gate-level runs cannot read the testbench's two probes
     - The testbench reads the delay buffer's two high-water marks by name. The gate-level
       stand-in supplies values that make any test reading them fail, so the review tests that
       report them run on the RTL only.
   * - Two of the delay buffer's proofs stop short of a codeword's life
     - ``dv/usrx/formal/buf`` runs at 16 words of buffer. Its stack rules hold to depth 38, which
       covers the longest codeword of its word stream with its worst stall. The check that no
       unread word is overwritten stops at depth 20 and in-order release at depth 17, because every
       further step roughly doubled their time. The ring first wraps near step 20, so a nearly full
       ring lies outside both bounds. PDR gave no answer on the overwrite check within 15 minutes
       of CPU time.
   * - The status-record proof is bounded and sees FEC-off bursts only
     - ``dv/usrx/formal/record`` checks one record per descriptor, in order, through the burst
       unit, delay buffer and parser to depth 20 at 4 descriptors. FEC codewords would wait on the
       decoder, which the harness leaves out.
   * - Some proved properties are checked concurrently by a testbench, not by the RTL
     - The concurrent forms of four proved properties need the testbench's own knowledge, so they
       run only under that testbench. The header decoder's unit test knows how many bits it flipped
       (``olv_hec_wide_small_a``, ``olv_hec_narrow_small_a``, ``olv_hec_wide_triple_a`` and
       ``olv_hec_narrow_triple_a``), and the delay buffer's unit test knows the search results
       (``olv_buf_order_a``). The status-record numbering is checked at the top level's ports
       (``olv_usrx_record_order_a``), because the descriptors enter the burst unit and the records
       leave the delineation. The top-level tests therefore check the buffer's in-order release and
       the decoder's flip cases through the scoreboard only. The other properties are asserted in
       the RTL: ``olv_usrx_fifo_order_a``, ``olv_usrx_fs_desc_record_a`` and
       ``olv_usrx_fs_record_desc_a`` for the records, and the delay buffer's own assertions
       (``olv_rs_buf_no_overwrite_a``, ``olv_rs_buf_ring_a``, ``olv_rs_buf_pop_top_a`` and the
       others).
   * - A failing bounded check of the delay buffer or status records ends without a trace
     - When ``abc bmc3`` finds a counterexample in these harnesses, the proof tool's conversion
       of the trace stops on an internal error, so the job ends as ERROR (still a failure). The
       same task run with ``smtbmc yices`` at the failing depth writes the trace.
   * - The delay buffer's record FIFO is not driven to its bound
     - The FIFO is sized from a counting bound (43 records at the shipped sizes, 19 at the small
       size, see the architecture), and its overflow assertion is on in every test.
       ``review_record_bound`` aims at the bound with one-word cuts every 7 cycles behind stalled
       FEC bursts and a blocked PLOAMu port, and reaches 17 of 43 and 8 of 19 records. The test
       shows the bound holds for those patterns, not that it is tight, so the sizing rests on the
       counting argument. Shrinking the FIFO in a copy (16 entries at full size, 4 and 7 at the
       small size) made the overflow assertion fire in this test only.
   * - The shared FIFO's RAM storage runs in its unit test only
     - ``olv_usrx_fifo`` moves a FIFO of more than 4,096 bits into the RAM wrapper, but every
       queue of the block fits in flip-flops at the shipped sizes. The FIFO's unit test runs both
       storage kinds against a reference queue, at full rate and with a reset in mid-traffic.
   * - Some counter and race cases are tested narrowly
     - The per-ONU HEC-failure and failed-codeword counters are not driven to saturation (the
       symbol and BIP counters are, at 12 bits in ``counter_saturation``). The ``race_*`` tests
       place one access against one event with the receiver otherwise idle. ``mix_long_regs``
       places clears and W1C writes against events under traffic, but rarely one to three
       cycles after an event, and it leaves HEC_CORRECTED, HEC_FAILED, DELINEATION_LOSSES,
       PLOAM_RECEIVED, PLOAM_DROPPED and causes 5 to 7 uncompared after a clear or W1C that
       falls while a burst is in flight (printed as such in its log).
   * - The testbench's model and environment are exact for register timing only when nothing
       is in flight
     - The reference model raises causes 0, 1, 2 and 4 when it predicts a report rather than
       when the report leaves the block, raises cause 3 at the event rather than two cycles
       later, and counts PLOAMu messages when they reach the port. The environment's drain waits
       its whole 200,000-cycle limit when a dropped PLOAMu message is not followed by a stored
       one (so the ``random`` lines need ``+max_cycles``), and its wait for a descriptor to be
       taken fails when a burst ahead holds its descriptors (a burst with no event, late
       descriptors or a cut-short line). The tests work around each, so none of them fails.
   * - Two queue bounds rest on rates outside the unit
     - The per-ONU update queue assumes reports of received bursts at least three cycles apart,
       which every legal burst gives. The token queue assumes that the parser takes a token no
       later than its first descriptor. Both carry assertions.
   * - The search unit's stacks are flip-flops
     - Eight stacks of 16 entries take 4,864 flip-flops, about 40% of the unit. A RAM would need
       two write ports and a read port. The delineation also delays the whole beat (about 870
       flip-flops) where a few fields would do.
   * - The decoding latency has no target
     - The ``latency`` test measures 131 cycles from a start word to the burst's first XGEM beat
       (70 from the end of its first codeword), and the tests only bound it at 512 cycles.
   * - Two planted faults are waived, not proved
     - M11 and M14 change the reset value of a register that is overwritten before any output
       can see it (``dv/usrx/mutants/waivers.tsv`` gives each reason). The miters of the whole
       search unit and parser did not close within five minutes. The proof of M02 assumes that a
       codeword never continues without its first word, which the burst unit's assertions check
       in simulation only.
   * - Two planted faults index one past an array
     - M18 and M28 write past the end of an array with a constant index. The simulator builds
       them and the proofs read them with that check off, but lint would refuse them.
