Upstream burst receiver known issues
====================================

Each line is a step not built yet, an unmeasured target, or a weakness found by a test, a proof
or by reading, with its reason. Every test in the receiver's section of the regression list
passes at the time of writing, so no test is listed.

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - No line and branch coverage, no proofs in CI, no layout, equivalence or gate-level run
     - Every unit now runs in the top level under its tests. These steps come next, and the make
       targets refuse ``BLOCK=usrx`` until then.
   * - The delay buffer's proofs are incomplete
     - ``dv/usrx/formal/buf`` proves in-order release and correction only as a bounded check to
       depth 17 at 16 words of buffer. The proofs that no unread word is overwritten and that the
       stack rules hold gave no answer within five minutes, and neither did the cover task.
   * - The header decoder's proof is undecided
     - ``dv/usrx/formal/hec`` states that every pattern of up to two flipped bits is corrected and
       every pattern of three fails. Neither k-induction nor PDR finished in 17 minutes for either
       width. The unit test checks every single and double error of many random headers instead.
   * - The top-level testbench has been built with the coverage simulator only once
     - The build takes about nine minutes, and one test (``review_nocodeword``) ran in it. The
       unit testbenches run in both simulators.
   * - The receiver testbench has no functional cover points
     - The tests count the cases they reach and fail when a planned case did not happen, but no
       covergroup collects them yet.
   * - The delay buffer's codeword records are sized by rule of thumb
     - The record FIFO holds the larger of 8 and one sixteenth of the buffer depth (32). Its
       overflow assertion has never fired, but the bound is not derived. Bursts cut after one
       word every seven cycles add one record each, so a parser stalled for about 220 cycles
       could fill it.
   * - Two queue bounds rest on rates outside the unit
     - The per-ONU update queue assumes reports of received bursts at least three cycles apart,
       which every legal burst gives. The token queue assumes that the parser takes a token no
       later than its first descriptor. Both carry assertions.
   * - The search unit's stacks are flip-flops
     - Eight stacks of 16 entries take 4,864 flip-flops, about 40% of the unit. A RAM would need
       two write ports and a read port. The delineation also delays the whole beat (about 870
       flip-flops) where a few fields would do.
   * - A unique-case warning at time zero in the solver
     - The solver's state is unknown until the first clock edge in reset, and its sequencing case
       reports no matching item once. Runs from a random start state do not show it.
   * - The decoding latency has no target
     - The tests measure 131 cycles from a start word to the burst's first XGEM beat (70 from the
       end of its first codeword) and only bound it at 512 cycles.
   * - Counter and interrupt races at the top level
     - A CTRL clear or an IRQ_STATUS write in the same cycle as an event is tested in the control
       unit's testbench only. Counter saturation is tested there at 8-bit counters.
   * - Two planted faults are waived, not proved
     - M11 and M14 change the reset value of a register that is overwritten before any output
       can see it (``dv/usrx/mutants/waivers.tsv`` gives each reason). The miters of the whole
       search unit and parser did not close within five minutes. The proof of M02 assumes that a
       codeword never continues without its first word, which the burst unit's assertions check
       in simulation only.
   * - Two planted faults index one past an array
     - M18 and M28 write past the end of an array with a constant index. The simulator builds
       them and the proofs read them with that check off, but lint would refuse them.
