Known issues
============

This list is for release 1.0 of the allocator. Each line is a failing test, a missed or unmeasured
target, a step not built yet, or a weakness found by a test or by reading, with its reason. The
failing tests are the regression lines marked ``known:``, which ``make test`` runs and reports
without failing.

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
   * - Setup slack before placement: co -24.2 ps at the slow corner, against not negative
       (``make synth``)
     - The worst path is the surplus room loop through the grant logic, which the pending extras
       did not touch; the estimate on that path moves by tens of picoseconds between runs with
       small RTL changes (+47.0 ps for the same path one commit earlier). The routed co layout
       meets setup with +692.3 ps and hold with +41.4 ps at the slow corner (``make pnr
       PNR_BUILD=co``). No attempt was made to move the estimate.
   * - After a pass abandoned by an early strobe, or cut by the deadline inside the assured sweep or
       the surplus rounds, the testbench may check invariants only
     - The specification leaves the state of slots that such a pass did not reach to timing, and
       some of it (credit fractions, poll ages, consumed hints) cannot be read back, so the model
       cannot follow. The tests reset the block to resume exact checking.
   * - A quiet window held while ``fs_frame`` skips numbers ages by one frame per strobe
     - The specification describes contiguous frame numbers only. The reference model drops a
       window whose frames have passed at once, so the two could differ after a skip.
   * - ``make coverage`` takes about 7.5 minutes on 8 cores
     - Most of it is compiling the testbench, whose test sequences become very large functions.
       The run is in CI, whose whole run took 16.5 minutes.
   * - Surplus fairness with weights 1 to 16 and low maxima (``fairness_mixed``): 11.33 quanta
       from the max-min fair share at full size, 9.75 at small size, against one quantum
     - When ceil((R - E) / W) is below the minimum grant, the quantum is raised to it and one
       round needs several frames, so a T-CONT capped by a per-frame maximum gets its cap only in
       the frames that the round reaches it. Three designs were tried: a quantum per round sized
       from the room, finishing an unfinished round first, and leaving the pending extras out of
       the quantum. Each mended another case and none this one. The next step is a quantum below
       the minimum grant, with the deficit carried until a grant of at least the minimum grant
       fits. The test stays in the regression as ``known:``.
   * - Overload fill under nested caps (``overload_nested``): 69.9% at full size, against 99%
     - Four rounds fill the room only when the T-CONTs that their demand or maximum stops below
       the fair level fall into at most three groups of equal remaining words per unit of weight.
       The test builds four such groups, so the rounds end with room left. Plain heterogeneous
       overload (``overload_mixed``) meets the target. The test stays in the regression as
       ``known:``.
   * - Overload fill at small size with quiet windows: 98.8% in ``overload_fill`` at 4,000-word
       frames (not in the regression list)
     - A cut can leave up to a minimum grant unused, which is more than 1% of a small frame's
       room. The full-size figure is the target's.
   * - A round abandoned by an early strobe or cut by a deadline stays unfinished, and its
       quantum cannot be read back over APB
     - The next pass finishes it at the saved quantum. The testbench reads RESUME's unfinished
       bit after such a pass but takes the quantum from the model, and falls back to invariant
       checks if the two could differ. That did not happen in the regression.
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
   * - Some unit-test bounds are not set by the specification
     - The surplus unit test allows a fresh round to start at most WordW + 3 cycles after the
       sweep before it; the specification gives no figure for this.
