Known issues
============

Each line is a failing test, a missed or unmeasured target, a step not built yet, or a weakness
found by a test or by reading, with its reason. Every test in the regression list passes at the
time of writing, so no test is listed.

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - The packer's invariants are proved to depth 24 only
     - An unbounded proof by PDR did not converge within an hour at 4 T-CONTs and 2 ONUs. Depth 24
       covers the longest walk of that size with six cycles of stall or restart. Splitting the
       check into four parallel tasks made its slowest part longer than the whole, so it stays one
       task of about 6.5 minutes.
   * - No formal proof for the sweeps, the surplus pass or the configuration block as a whole
     - Proofs cover the packer, the SRAM arbiters, the sweep FIFO, the status intake and the
       command queue. The other units are covered by simulation, unit testbenches and assertions.
   * - One property of the command-queue proof (no hold while a commit sweep runs) has no
       concurrent assertion in the simulator
     - It spans the sequencer and the command queue, and neither module sees both signals. The
       proof's harness checks it.
   * - The equivalence proofs run with the checker's control rule off
     - With the rule on, the checker finds no partner for the reset synchronizer's output register
       and gives no answer in any mode tried. A script checks the netlist's clock and reset wiring
       in its place before every proof. A stricter proof that compares the designs only after a
       common reset was not decided: once it reported a difference at one macro write-data pin
       with a trace it marked incomplete (a clock edge exactly at reset release), and once it gave
       no answer in 30 minutes.
   * - The layout's timing uses one view of the SRAM macros at both corners
     - The fakeram Liberty files have a single view (0.7 V, 25 C). The layout stops after detailed
       route: no GDS is merged and no DRC deck beyond the router's own is run.
   * - The synthesis estimate of setup slack moves by up to about 100 ps between runs with small
       RTL changes
     - One run in this work reported -95.3 ps for co; the routed layout of the same RTL met
       timing with +583.8 ps. The README gives the figures of the final run.
   * - After a pass abandoned by an early strobe, or cut by the deadline inside the assured sweep or
       the surplus rounds, the testbench may check invariants only
     - The specification leaves the state of slots that such a pass did not reach to timing, and
       some of it (credit fractions, poll ages, consumed hints) cannot be read back, so the model
       cannot follow. The tests reset the block to resume exact checking.
   * - A quiet window held while ``fs_frame`` skips numbers ages by one frame per strobe
     - The specification describes contiguous frame numbers only. The reference model drops a
       window whose frames have passed at once, so the two could differ after a skip.
   * - Immediate assertions of the surplus grant logic fire at time 0 when Verilator starts the
       design from random values
     - The grant logic is combinational and its checks are not held off by reset, so random
       register values ahead of reset can break them. The simulator used by ``make test`` runs the
       ``+random_init`` tests cleanly; the coverage run starts those tests from reset values.
   * - ``make coverage`` takes about 7.5 minutes on 8 cores
     - Most of it is compiling the testbench, whose test sequences become very large functions.
       The run is in CI, whose whole run took 16.5 minutes.
   * - Two planted faults (M12, M13) now apply to another line with the same text
     - Edits after the draw moved the drawn line, and the script picks the nearest line with the
       same text. Both faults are proved equivalent where they now land; the drawn lines were not
       re-checked.
