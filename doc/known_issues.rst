Known issues
============

This list is for release 1.1 of the allocator. Each line is a failing test, a missed or unmeasured
target, a step not built yet, or a weakness found by a test or by reading, with its reason. The
failing tests are the regression lines marked ``known:``, which ``make test`` runs and reports
without failing. A figure that names a test was measured by that test's line of the regression
list, run alone with ``make test VARIANT=<kind> TEST=<test> SEED=<seed>`` and the line's plusargs
in ``ARGS``.

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - The packer's invariants are proved to depth 24 only
     - An unbounded proof by PDR did not converge within an hour at 4 T-CONTs and 2 ONUs. Depth 24
       covers the longest walk of that size with six cycles of stall or restart. Splitting the
       check into four parallel tasks made its slowest part longer than the whole, so it stays one
       task of about 6.5 minutes (``make formal``).
   * - No formal proof for the sweeps, the surplus pass or the configuration block as a whole
     - Proofs cover the packer, the SRAM arbiters, the sweep FIFO, the status intake and the
       command queue. The other units are covered by simulation, unit testbenches and assertions.
   * - One property of the command-queue proof (no hold while a commit sweep runs) has no
       concurrent assertion in the simulator
     - It spans the sequencer and the command queue, and neither module sees both signals. The
       proof's harness checks it.
   * - The equivalence proofs do not check clock and reset pins for pulses that the RTL lacks
     - With that check on, the checker pairs nothing with the reset synchronizer's output register
       and gives no answer in any mode tried. A script checks the netlist's clock and reset wiring
       in its place before every proof. A stricter proof that compares the designs only after a
       common reset was not decided: once it reported a difference at one macro write-data pin
       with a trace it marked incomplete (a clock edge exactly at reset release), and once it gave
       no answer in 30 minutes.
   * - The layout's timing uses one view of the SRAM macros at both corners
     - The fakeram Liberty files have a single view (0.7 V, 25 C). The layout stops after detailed
       route: no GDS is merged and no DRC deck beyond the router's own is run.
   * - After a pass abandoned by an early strobe, or cut by the deadline inside the assured sweep or
       the surplus rounds, the testbench may check invariants only
     - The specification leaves the state of slots that such a pass did not reach to timing, and
       some of it (credit fractions, poll ages, consumed hints) cannot be read back, so the model
       cannot follow. The tests reset the block to resume exact checking.
   * - A quiet window held while ``fs_frame`` skips numbers ages by one frame per strobe
     - The specification describes contiguous frame numbers only. The reference model drops a
       window whose frames have passed at once, so the two could differ after a skip.
   * - ``make coverage`` takes about 13 minutes in CI
     - Most of it is compiling the testbench, whose test sequences become very large functions.
       In the whole CI run (``.ci/run``, 1,488 s) it took 864 s, beside the receiver's chain and
       both blocks' proofs.
   * - Overload fill at small size with quiet windows is checked where the specification states
       no bound
     - At 4,000-word frames a minimum grant plus one burst's extras is more than 1% of a frame's
       room for data, and the specification states the fill bound only where that sum is below 1%
       of the room. ``overload_fill`` still checks 99% at this size and passes, with 100.000% in
       the lowest of 10 maps and in the first maps after 4 changes (``make test VARIANT=sr_small
       TEST=overload_fill``), but a cut could miss it there without breaking the specification.
       Its quiet window of 20,000 words covers five whole frames. Those maps have no room for data,
       so the testbench counts them and leaves them out of the fill figures. The full-size figure
       is the target's.
   * - A round abandoned by an early strobe or cut by a deadline stays unfinished, and its
       quantum cannot be read back over APB
     - The next pass finishes it at the saved quantum. The testbench reads RESUME's unfinished
       bit and LEVEL after such a pass and takes the quantum from the model's rounds whose sum
       meets LEVEL, and falls back to invariant checks when that leaves more than one choice.
   * - Some assertions are not disabled in reset and were not analysed for a random start
     - In ``olv_dba``, ``olv_cfg``, ``olv_sp`` and ``olv_sp_div`` a few checks lack a reset
       hold-off; they are constant or reset-value checks and did not fire in the random-start
       tests. The grant, stage, fixed, assured and demand checks and the reset synchronizer's
       checks are held off until a reset has taken effect.
   * - The top-level interrupt checks read ``irq_status`` and ``irq_enable`` inside ``u_cfg``,
       and the port-open check uses the sequencer's ``init_done``
     - Nothing new is brought out for the checks, so a rename inside ``olv_cfg`` breaks them at
       compile time, and a wrong ``init_done`` is not caught by the port check.
   * - The type parameters accept only structs of the package's shape
     - The units read fields by name (``slot``, ``lane_we``, ``wdata``, ``shadow``, ``live``,
       ``state`` and the rest), and no test binds another type.
   * - The surplus unit test measures but does not bound how soon a round starts
     - A sized round starts at most 29 cycles after the sweep before it in ``sp_size``. The
       specification gives no figure, so the test checks none beyond its watchdog.
   * - The sweep still gathers the extras of a later round, which the rules leave at 0 but for
       slots that a finishing round passes over
     - After a fresh round every slot without an allocation is held, and a held slot's deficit
       alone fails the minimum grant, and the round after a finishing round takes its quantum
       from the carried level. A temporary assertion in the model never saw a later round with E
       above 0 over 12 tests. The logic (per-ONU flags of the round sweeps, an adder) was left in
       place, since the specification states E for every round.
   * - The first overloaded map after reset fills 97.509% in ``surplus_level`` and
       ``surplus_cut``, against 99%
     - Its maxima are nested in six groups, and from a level of 0 each of the four fresh rounds
       stops about one group, so the room left after the fourth stays idle. Every later map fills
       100%. The ``surplus_level`` line is ``known:``. ``surplus_cut`` prints that first map's
       figure without checking it and checks every later map.
   * - Maxima nested in five groups leave the first overloaded map at 88.944%
       (``surplus_nested_first``, against 99%)
     - From a level of 0 each fresh round stops one group, and the fifth group would need a
       fifth round, which the four-round budget of the requirements does not allow. The other 15
       maps measured start from the carried level and fill at least 99%. The line is ``known:``.
   * - A T-CONT whose share is below G can end 64 frames slightly more than one quantum from its
       share (``fairness_rates_mixed`` 3: 1.05 quanta, ``fairness_near_grant`` 3 with ``+mixed``:
       1.00 quanta, ``fairness_rates_mixed`` 5 under the coverage run's simulator: 1.02 quanta,
       against one quantum)
     - Such a T-CONT takes its surplus in records of G, raised at half a record, so its deficit
       moves between minus and plus half a record and at either end of a window it can be up to
       one record, G, from its share. One quantum is G for it, and the drift of the level over 64
       frames adds the rest: with seed 3 Alloc-ID 809 (weight 2, unlimited, share 8.0 words a
       frame) ends 16.7 words behind (496 surplus words against 512.7), and with seed 3 of the
       mixed population Alloc-ID 405 (weight 3) ends 16.0 words from its share. The coverage
       run's simulator draws another population from seed 5 of the first test, in which Alloc-ID
       825 (weight 2, share 8.3 words a frame) ends 16.3 words behind. The other seeds of both
       tests, ``fairness_at_maximum`` and ``surplus_aging`` end within 0.99 quanta. These lines
       are ``known:``.
   * - Setup slack before placement is +37.0 ps for sr and +91.8 ps for co, and the co build
       has 29,677 standard cells against the limit of 30,000 (``make synth``). Both figures move
       by tens of picoseconds or a few hundred cells with small changes elsewhere in the RTL
     - Synthesis restructures the whole flattened netlist, so two changes that each meet both
       targets can miss one together. The allocator is synthesized at high effort and aims 7%
       inside the period to keep both margins. Both builds meet timing after layout with more
       than 700 ps of setup slack, because the estimate before placement is pessimistic for the
       paths through the state lanes. Further cells could come from the two-entry join queue and
       the sweep's offer and write-back registers, the largest register groups.
   * - A finishing round that starts at the resume pointer can hold the reserve for an absorber
       early in the ring (``surplus_reserve`` with ``+population=early``: 12 slots passed by in 12
       of 24 passes)
     - The finishing round visits the slots from the pointer on before it reaches the absorber's
       visit of the next fresh round, so capped slots there are held back although the absorber
       comes first in the ring. Fill stays at 100.000% in that test.
   * - The specification does not give the cycle in which a quiet rejection counts in
       QUIET_REJECT
     - A port request's answer comes one cycle after its handshake and an APB request's within a
       few cycles, and the count follows the answer. ``quiet_reject_flood`` measures that a
       malformed QUIET_REQ's rejection survives a clearing write up to 2 cycles after its access
       phase and reports it as a figure. The common testbench takes a port rejection as counted
       at its handshake when it accounts for a clearing write, so the flood test clears the
       counter cleanly before handing back to it.
   * - The sweep unit test's seed 3 at full size does not reach every scenario under the coverage
       run's simulator (``sweep_steady 3``)
     - It passes in the simulator of ``make test``. The coverage run's simulator draws another
       population from the same seed, in which no first fresh round steps up from the level. Seed
       4, which reaches every scenario in both, runs beside it. The line is ``known:``.
   * - Planted fault M64 is waived
     - Its faulty copy indexes past the quiet-window array with a constant in a generate loop. Lint
       and the proof's reader refuse it as an error, while the simulator drops the assignments out
       of range and runs a copy that behaves as the design, so neither a test nor a proof can
       judge it. The reason is in the waivers beside the planted-fault table.
   * - Eight planted faults are caught only by the RTL's own assertions (M07, M21, M34, M40, M42,
       M43, M45 and M49 of the planted-fault table)
     - The testbench's checks at the ports pass under each of them, so a fault of the same kind
       in a netlist, where the assertions are absent, would go unseen by these tests. The
       sweep's wrong resume-pointer move (M54) is caught only by the sweep unit test, not by the
       full-size surplus tests.
   * - The third entry of the sweep's counted-flag history is reached by no test
     - The entry count follows from the pipeline bound. With two entries no test fails, with one
       the flag assertion and the sweep unit test catch the wrong E.
   * - The weighted-product pairing check in ``olv_sweep_weigh`` repeats the design's rule for
       choosing the quantum
     - It checks the pipeline and the pairing of product and slot, not the rule itself, which
       the sweep unit test and the model check at the ports.
