Known issues
============

Each line is a failing test, a missed or unmeasured target, or a step not built yet, with its
reason. Every test in the regression list passes at the time of writing, so no test is listed.

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Place and route, equivalence of the routed netlist and a gate-level test are not scripted
     - They belong to a release. The timing figures in the README are the synthesis estimate
       before placement, with a margin of 49.6 ps in the co build.
   * - The packer's invariants are proved to depth 24 only
     - An unbounded proof by PDR did not converge within an hour at 4 T-CONTs and 2 ONUs. Depth 24
       covers the longest walk of that size with six cycles of stall or restart.
   * - Only the packer has a formal proof
     - The other units are covered by simulation, unit testbenches and assertions.
   * - After a pass abandoned by an early strobe the testbench checks the invariants only
     - The specification leaves the state of slots that the abandoned sweeps did not reach to
       timing, and some of it (ages, fractions) cannot be read back, so the model cannot follow.
   * - A quiet window held while ``fs_frame`` skips numbers ages by one frame per strobe
     - The specification describes contiguous frame numbers only. The reference model drops a
       window whose frames have passed at once, so the two could differ after a skip.
   * - ``make coverage`` is not part of CI yet, and it fails today
     - Line and branch coverage of the RTL is 99.6% and 98.5% (target 90%), and every cover point
       of the test plan is hit, but the intake unit test hangs under Verilator on seed 3 (it
       passes in the simulator used by ``make test``), so the run counts it as failed after ten
       minutes. The likely cause is the testbench's flush step, which waits for a hint to be taken
       while its hold flag can still be set from the last traffic cycle.
   * - Two planted faults (M12, M13) now apply to another line with the same text
     - Edits after the draw moved the drawn line, and the script picks the nearest line with the
       same text. Both faults are proved equivalent where they now land; the drawn lines were not
       re-checked.
