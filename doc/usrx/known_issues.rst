Upstream burst receiver known issues
====================================

Each line is a step not built yet, an unmeasured target, or a weakness found by a test, a proof
or by reading, with its reason. Tests of the receiver's section of the regression list that fail
are marked there as known and named here.

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - No layout, equivalence or gate-level run
     - Every unit now runs in the top level under its tests. These steps come next, and the make
       targets refuse ``BLOCK=usrx`` until then.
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
   * - One top-level test fails in the coverage simulator only
     - Every top-level test of the regression has also run in the coverage simulator with its
       covergroups. ``review_stall_ring`` seed 3 from a random start state stops there at the first
       clock edge in reset, on the top level's assertion ``olv_usrx_no_apb_in_reset_a``. ``pready``
       starts high in that state and stays high after ``rst_n`` falls, until the first clock edge.
       The testbench, as the design review decided, checks the outputs from the second edge in
       reset only, and the assertion does not wait for it. The test passes in the regression's
       simulator. It makes ``make coverage BLOCK=usrx`` fail, whose figures otherwise meet the
       targets.
   * - No test drives the delay buffer's record FIFO towards its bound
     - The FIFO is sized from a counting bound (43 records at the shipped sizes, see the
       architecture), and its overflow assertion is on in every test. No top-level test yet
       reports the FIFO's high-water mark (``entry_high`` in ``olv_rs_buf``) or aims at the bound
       with cut bursts behind a stalled parser.
   * - The shared FIFO's RAM storage runs in its unit test only
     - ``olv_usrx_fifo`` moves a FIFO of more than 4,096 bits into the RAM wrapper, but every
       queue of the block fits in flip-flops at the shipped sizes. The FIFO's unit test runs both
       storage kinds against a reference queue, at full rate and with a reset in mid-traffic.
   * - Two queue bounds rest on rates outside the unit
     - The per-ONU update queue assumes reports of received bursts at least three cycles apart,
       which every legal burst gives. The token queue assumes that the parser takes a token no
       later than its first descriptor. Both carry assertions.
   * - The search unit's stacks are flip-flops
     - Eight stacks of 16 entries take 4,864 flip-flops, about 40% of the unit. A RAM would need
       two write ports and a read port. The delineation also delays the whole beat (about 870
       flip-flops) where a few fields would do.
   * - The decoding latency has no target
     - The tests measure 131 cycles from a start word to the burst's first XGEM beat (70 from the
       end of its first codeword) and only bound it at 512 cycles.
   * - A CTRL clear in the counting cycle cannot be checked exactly at the ports
     - The specification gives the cycle in which a counter counts only as a bound, and does not
       say in which cycle a CTRL write takes effect or which cycle's state a read returns. The
       race tests check that a clear before the event keeps it and that a clear at a time when a
       read already sees the event loses it. A clear in the very cycle of a lost burst's report
       loses the count, which holds only if the count is taken in that cycle or the clear acts one
       cycle after its access phase (IRQ_STATUS writes act at the end of theirs).
   * - Two planted faults are waived, not proved
     - M11 and M14 change the reset value of a register that is overwritten before any output
       can see it (``dv/usrx/mutants/waivers.tsv`` gives each reason). The miters of the whole
       search unit and parser did not close within five minutes. The proof of M02 assumes that a
       codeword never continues without its first word, which the burst unit's assertions check
       in simulation only.
   * - Two planted faults index one past an array
     - M18 and M28 write past the end of an array with a constant index. The simulator builds
       them and the proofs read them with that check off, but lint would refuse them.
