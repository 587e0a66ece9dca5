Design review
=============

The plan was reviewed before any RTL was written, with only the requirements and the plan at
hand, by working concrete cases through it. A second set of cases came later from a
reading of the plan against the requirements. Each case below held against the design of its time.
The fix is in the specification and the RTL, except for the open cases whose rows give the reason
there is none, and the last column names the test or run that covers it. Where a later row changes
a rule, the later row holds. The later rows come from a code review of the first release and from
the tests written for it. The eight after those come from the review of the surplus redesign of
release 1.1 (the first five) and from the tests that measured it. The next five come from cases run
at the block's ports after release 1.1, and the last four from a review of the rules that those
cases brought in, three of which stay open and are listed in the known issues. The row after
them comes from a test of passes cut near the end of their fixed sweep, and the last five from a
second set of cases run at the block's ports, one of which stays open and one only partly mended. Tests run with
``make test TEST=<name>`` (top level) or are listed in ``dv/regress.list``.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Two-bit frame tags alias after four frames: an ONU polled every fourth frame finds its
       burst still marked open, no overhead is charged and its list loops forever.
     - high
     - Burst-open state is a flip-flop vector cleared by every fixed sweep. The fixed sweep
       rewrites every per-map field and clears the status record it used. List walks are bounded
       by an assertion.
     - ``poll_stagger`` (poll interval 4, 20 frames), packer list-walk assertion
   * - A PLOAMu request written mid-pass is emitted by the packer although the sweep never
       charged its 12 words, and clearing it on emission loses it when the map is aborted.
     - high
     - Requests are armed at the strobe, charged when the burst opens, emitted only where
       charged, and removed only after a map that carried them was sent.
     - ``ploam_midframe``, ``cfg_basic`` (PLOAMu table rules)
   * - A report from a burst at the end of the frame arrives after the next strobe and is
       reconciled against one map only, so backlog already granted is granted again.
     - high
     - Records carry their upstream frame, the state keeps three maps of history, and the
       reconciliation subtracts every map after the report's frame.
     - ``late_report``, ``rpt`` unit test (demand cases)
   * - Read-modify-write intake cannot keep up with 256 bursts of four one-word allocations.
     - high
     - One record per allocation, written blind in one cycle into the lane of its arrival
       parity, with the checks moved to the fixed sweep. Poll ages start staggered by slot.
     - ``poll_burst`` (small and full size), intake assertion that no record is lost
   * - A minimum grant above the quantum starves weight-1 T-CONTs and zeroes their deficit.
     - high
     - The quantum is at least the minimum grant, and the deficit is cleared only when demand or
       maximum is exhausted.
     - ``sp_arith`` and ``sp_fair`` unit tests, ``fairness64``
   * - One pending hint per T-CONT is overwritten before use, and a hint is granted on top of a
       reported backlog.
     - high (co)
     - One hint lane per target map modulo 4; the hint raises the demand to at most the hinted
       words, is served from assured credit first, and is cleared by the assured sweep.
     - ``hint_lead``, ``hint_overshoot``
   * - Surplus is granted after a quiet window left too little room for another T-CONT's
       assured grant.
     - medium
     - A refused or cut fixed or assured grant raises a shortfall flag that suppresses the
       surplus rounds.
     - ``shortfall_quiet``
   * - The fallback map cannot finish before the strobe while intake takes most cycles.
     - medium
     - Blind-write intake bounds the loss, the fallback walks only the fixed-sweep lists, and the
       deadline is limited to 35,000.
     - ``deadline_fallback``
   * - The invariants are undefined for DBRu words, fixed words and polls.
     - medium
     - The specification defines data words and the demand used by the invariants once, and the
       scoreboard checks exactly that.
     - every top-level test (scoreboard invariants)
   * - A driver read of an SRAM value holds APB for thousands of cycles behind the sweeps.
     - low
     - SRAM reads are queued commands with a done bit and data registers.
     - ``cfg_basic`` (queued reads during sweeps), ``reg_errors``
   * - Commit, a write, and a second commit in one frame made the write live one frame late.
     - low
     - The drain phase runs the queue up to the last COMMIT pushed before the strobe.
     - ``cfg_basic`` (two commits in one frame)
   * - After a reset of the block alone its frame count disagrees with the frame numbers in the
       status records for good.
     - high
     - The frame number is loaded from the framer at every strobe, and records are ignored
       until the first strobe after initialization.
     - ``reset_mid_traffic``, ``seq`` unit test
   * - Banked assured credit lets early slots take the room that later slots' current
       guarantees need.
     - high
     - Credits keep only their fraction between frames, so no whole words are banked.
     - ``banked_credit``
   * - The last surplus round ignores weights and gives all remaining room to the first
       T-CONT.
     - high
     - Every round uses the weighted quantum of round 1 (see the three rows below).
     - ``sp_fair`` unit test, ``round_caps``
   * - Probes for idle monitor-sourced T-CONTs are granted in the fixed sweep, ahead of
       assured grants.
     - medium
     - Probes are offered in the first surplus round, after every guarantee.
     - ``probe_order``
   * - Backlogged T-CONTs waiting several frames for their surplus turn lose their demand to
       aging before they are served.
     - medium
     - A report-sourced T-CONT with demand is polled once its report is two frames old.
     - ``aging_poll``

The surplus rounds changed three more times while the RTL was built, each time because the
surplus unit test or a directed test showed a case where the rules as written missed the fairness
target of one quantum. These changes went through the same kind of check: each failing case was
worked on the reference of the unit test and on the top-level model before the rule was changed.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Under steady overload the room runs out at the same slot every frame, the resume pointer
       moves past it, and that slot's carried deficit is never served; slots visited after the
       room is nearly gone gather up to four quanta of allowance for nothing.
     - high
     - The rounds end at the first slot that the room cuts, and the resume pointer stays on it.
     - ``sp_fair`` unit test (2.5 to 10.8 quanta off before the fix)
   * - The cut slot is resumed with a second quantum on top of the deficit it still carries, and
       the quantum changes with the room left from frame to frame.
     - high
     - The cut slot's turn stays open, so the next pass serves its deficit alone first, and the
       quantum is sized from the whole frame. A cut always leaves at least one minimum grant owed,
       so the open turn never grants less than the minimum grant.
     - ``sp_fair`` unit test (worst 0.98 quanta after the fix)
   * - Five T-CONTs with different maxima and two uncapped ones: round 2 starts at the slot that
       was cut last and hands it a larger round-2 quantum every frame, so the weight-1 T-CONT
       falls three quanta behind within 24 frames.
     - high
     - One quantum per pass, from the weight sum of round 1, used by every round.
     - ``round_caps``

Later, the tests written for requests that meet on one resource and the long random tests found
six more cases. The first three were faults of the RTL against the specification as it stood.
The other three were gaps in the specification, which now settles them.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A QUIET_REQ written in the last cycle of a frame reached the window table after the strobe,
       so its window was counted from the next frame and covered one map too late.
     - medium
     - The register block passes the request on in its access phase, unregistered, as the port
       does.
     - ``meet_quiet_edge``
   * - A ``map_done`` in the strobe's own cycle closed the map, so no ``map_abort`` followed and
       MAP_LOST did not count.
     - medium
     - The emitter treats cycle 0 of the frame as the strobe cycle: a map still open there is lost
       and aborted in cycle 1.
     - ``meet_strobe_done``
   * - A deadline of one cycle never fired, and a deadline of two or three cycles depended on when
       the commit phase changed it.
     - medium
     - The map is open from the strobe, and each pass latches the deadline that is live at its
       strobe. A committed deadline takes effect one pass later.
     - ``meet_deadline_commit``
   * - Status records one per cycle hold ``hint_ready`` low for as long as they arrive, because
       they are stored ahead of hints; the specification promised a few cycles.
     - low
     - Records keep their priority, since a dropped record costs more than a late hint. The
       specification bounds the low spell by the run of records plus 8 cycles.
     - ``stress_random`` (co)
   * - A commit that raised the minimum grant after a cut left the open turn's deficit below it,
       and the open turn then granted less than the minimum grant.
     - medium
     - An open turn whose deficit is below the minimum grant takes an ordinary turn.
     - ``stress_random``, ``sweep_basic`` unit test
   * - A deadline in the assured sweep or the surplus rounds leaves credit fractions, consumed
       hints, probes and the SHORTFALL count to cycle timing, beyond the deficits and resume
       pointer that the specification named.
     - low
     - The specification names all of this state. None of it breaks an invariant.
     - ``stress_random`` with ``+sweep_deadline``
   * - Under overload with most of the weight capped at low maxima, four rounds of one quantum
       sized from the frame granted about half the room (1,000 T-CONTs capped at 10 words, 24
       uncapped, all of weight 1).
     - high
     - Every fresh round is sized from the room, weight sum and pending extras at its start
       (water filling), so the second round shares what the capped T-CONTs left.
     - ``overload_mixed``, ``sp_size`` unit test
   * - With a quantum per round, the cut slot's open turn took the rest of a small later-round
       turn in place of a whole round-1 turn, and the slots near the cut fell several quanta
       behind their share.
     - high
     - A round that the room stops is finished first in the next pass, at its own quantum, and
       fresh rounds start from slot 0, so every slot gets one visit per round.
     - ``sp_fair`` unit test, ``fairness64`` (sr and sr_small), ``round_caps``
   * - A fresh round sized without the overheads and DBRu words of its first allocations needed
       about a third more room than the frame, so a T-CONT capped by a per-frame maximum got its
       cap only in the frames the round reached it.
     - medium
     - The sweep that builds the weight sum also gathers the pending extras, and the quantum is
       sized from the room less them. The case where the minimum grant raises the quantum is
       still open (known issues).
     - ``fairness_mixed``, ``sweep_basic`` unit test
   * - Immediate checks in the combinational grant, stage, fixed, assured and demand logic, and
       the reset synchronizer's checks, fired from a random start before reset.
     - low
     - The checks are clocked and held off in reset; the synchronizer's are armed once a reset
       has taken effect. Coverage runs the random-start tests from random contents.
     - ``+random_init`` lines of the regression, in ``make test`` and ``make coverage``
   * - The top level had no assertions for the port rules.
     - low
     - Seventeen assertions at the end of ``olv_dba`` cover the record, quiet and hint
       handshakes, the map pulses and counts, ports closed in reset and the interrupt.
     - every top-level test; each assertion was seen to fire on a planted break
   * - 1,024 backlogged T-CONTs of weight 1, G = 16, maxima of 4 to 256 words in six groups and
       16 unlimited: four rounds from zero reach 97.4%, and restarting from zero whenever the
       carried level overshoots (rounding, a commit, a finishing round) brought the under-fill
       back about every second map.
     - high
     - The first fresh round steps down from the carried level as well as up, the level is kept
       through a finishing round, and the round restarts from zero only after reset or when no
       T-CONT is left short at the level and the room does not suffice.
     - ``surplus_level`` (steady population and a commit that changes a quarter of the T-CONTs)
   * - Whole-word rounding lets a round ask for a few words more than the room, and a refused
       grant of an unlimited T-CONT in the last slot left 336 words idle.
     - high
     - A candidate that does not fit is cut to what fits and granted if the record still passes
       the minimum grant; the rest stays owed and the round stops unfinished. The start from
       zero subtracts the carried deficits.
     - ``surplus_cut``
   * - With the minimum grant tested on each round's increment, later rounds offered one word to
       T-CONTs already holding 26 and refused it, 376 words idle at weight 1 and 91.7% with
       weights 1 to 16.
     - high
     - The minimum grant is tested on the T-CONT's record in the map.
     - ``surplus_record`` (weights 1, and 1 to 16)
   * - Extras reserved for 64 bursts whose T-CONTs all stay below the minimum grant kept 2,816
       words out of every round.
     - medium
     - Extras count only for T-CONTs whose candidate passes the minimum grant, one flag per ONU.
     - ``surplus_bursts``
   * - A weight-1 T-CONT held below the minimum grant for seven frames sends no DBRu, and its
       report aged out and zeroed its deficit.
     - medium
     - The deficit is kept while the T-CONT stays eligible, and the fixed sweep's report-age poll
       keeps a held T-CONT's report fresh.
     - ``surplus_aging``
   * - A T-CONT whose maximum is below the minimum grant (maximum 10, 3 assured words, G = 16)
       takes its whole maximum only every second frame, and zeroing its deficit at that grant
       and at the later rounds' visits held it at 3.5 words a frame against a share of 5.6
       (8.4 quanta over 64 frames).
     - high
     - A whole grant on a record below G keeps the rest of its allowance, up to one more such
       grant, and a slot stopped by its demand or maximum keeps its deficit.
     - ``fairness_mixed`` (sr and sr_small)
   * - The step from the carried level summed whole-word candidates, so every short T-CONT's
       rounding could overshoot the room by up to a word and nearly every pass was cut near the
       end of the ring.
     - medium
     - The level's word sum is kept in 1/256 of a word, with each short T-CONT's fraction.
     - ``fairness64``, ``sweep_basic`` unit test
   * - A later round set aside extras for T-CONTs whose candidate passed at the quantum just run;
       the next quantum was far smaller, they stayed held, and the room set aside stayed idle
       (97.2% fill with weights 1 to 16).
     - medium
     - A later round sets extras aside only for T-CONTs whose deficit alone passes the minimum
       grant; a burst that a held T-CONT opens is paid from the room, with a cut if it runs out.
     - ``surplus_record 2``, ``surplus_bursts``
   * - ONUs made inactive, active with no T-CONT, or active with only T-CONTs that are never
       allocated kept their PLOAMu requests for ever, since only a charge in a map that went out
       retired one. Eight such requests filled the table and every later PLOAM_REQ completed with
       PSLVERR until a reset.
     - high
     - When a fixed sweep runs to its end, a pending request whose ONU has no T-CONT that can open
       a burst is withdrawn. Such a T-CONT is eligible and either is report-sourced, has a fixed
       rate above 0, is monitor-sourced with a maximum above 0, or in the co build is hint-enabled
       with a maximum above 0 and an assured rate or weight above 0. The table learns this from the
       fixed sweep's own T-CONT and ONU reads.
     - ``ploam_inactive``, ``ploam_no_tcont``, ``ploam_never_granted``, ``ploam_can_open``,
       ``ploam_withdraw_timing``, ``ploam_abandon``, ``ploam_churn``, ``ploam_churn_reset``,
       ``cfg_basic`` (withdrawal and opener cases)
   * - A reset of the block alone in the pack phase left the records already taken with the
       framer, which does not see that reset, so after the next map it held 437 records against
       a count of 400, with overlapping StartTimes.
     - high
     - ``map_abort`` is asserted once as the block leaves reset, in the third cycle after
       ``rst_n`` rises, whether or not a map was cut. A reset that starts again before it gives
       one, after its own release.
     - ``reset_pack``, ``reset_twice``, ``ploam_churn_reset``, ``stress_reset``, ``olv_emit``
       reset-abort assertions
   * - A T-CONT whose burst needs 361 extra words, with 376 words left after the fixed grants, was
       cut with a grant of 0. The rounds ended at it and every later pass's finishing round
       resumed there, so a T-CONT after it on an open burst got nothing and the room stayed idle.
       With a minimum grant above the frame no map granted anything from the third on.
     - high
     - A slot whose least passing record does not fit in the room left is passed by: it keeps its
       allowance, the resume pointer stays, the round goes on, and the slot sits out the next
       round's W, n and E. A cut always grants the rest of the room.
     - ``surplus_unfit``, ``surplus_unfit_large``, ``surplus_passed_allowance``, ``sweep_tight``
       unit test
   * - A T-CONT of weight 4 with a maximum of 17 and a share of 15.4 words a frame (G = 16) took
       its maximum every second frame, which cleared its deficit, and gathered none of the later
       rounds' quanta in the frames it reached its maximum: 544 words against a share of 987
       over 64 frames, 27.7 quanta off (32 with weights 1 to 16 and low maxima).
     - high
     - A whole grant of the remaining maximum with demand left keeps the rest of the allowance up
       to the deficit the slot had when the rounds began, and a slot stopped there gathers its
       quantum on every later visit up to the same bound, so a T-CONT capped at the level (weight
       7, maximum 40, 3 words assured) gathers nothing that a quiet window could let it spend.
       With weights 1 to 16 and low maxima the worst T-CONT still ends 2.10 quanta off, because
       the quanta of the frames in which it reaches its maximum are not owed to it (known issues).
     - ``fairness_near_grant``, ``fairness_mixed``, ``sweep_steady`` unit test, and
       ``fairness_near_grant 2 +mixed`` as a known failing line
   * - Weight-1 T-CONTs under steady overload: a finishing round at 0.56 words granted nothing but
       took one of the four rounds, the first fresh round stepped below the level, and later
       rounds of a fraction of a word left every slot short of its next word because the
       deficits carried equal fractions. Every third map filled about 98.7%.
     - high
     - A later round divides 256(R - E + n) by W, n the slots in W, so every slot can round up by
       a word and the room usually runs out within the round. The finishing round does not count
       among the four fresh rounds, since it completes a round that an earlier pass started.
     - ``overload_steady``, ``overload_nested`` first map, ``sweep_steady`` unit test
   * - 1,024 backlogged T-CONTs of weight 1, overhead 20 and G = 64: each is owed about 32 words a
       frame and is held most frames. Six of 120 overloaded maps fill below 99%, the lowest
       88.243%.
     - high
     - None. The first fresh round steps down to 0, and the later rounds are sized over W and n of
       every open slot, held ones included, so four rounds hand out only the share of the T-CONTs
       already at G. The specification states the fill bound only where every T-CONT that takes
       surplus has a share of at least G. The miss is a known issue.
     - ``surplus_held_level`` (known failing line)
   * - Maxima nested in five groups (1, 36, 143, 318 and 490 words, and 12 unlimited T-CONTs of
       1,024) with every demand in place in the first overloaded map after reset and commit,
       whose first fresh round starts from zero: that map fills 88.944%.
     - medium
     - None. From a level of 0 each fresh round stops one group, and a fifth group would need a
       fifth round, which the four-round budget of the requirements does not allow. The later maps
       of the test start from the carried level and fill at least 99%. The miss is a known issue.
     - ``surplus_nested_first`` (known failing line)
   * - Burst extras large against the room for data: overhead 359 on every ONU and 100 capped
       T-CONTs on ONUs of their own leave 370 words, too few for a record of G on a new burst of
       360 extra words, so the four unlimited T-CONTs on ONUs of their own are passed by. One map
       of 24 fills 87.153% of its data room.
     - medium
     - None. No slot's least record fits in the words left, so they stay idle. One burst's extras
       is below 1% of the frame but 12% of the data room, which the specification's fill bound
       excludes. The miss is a known issue.
     - ``surplus_extras_room`` (known failing line)
   * - A T-CONT of weight 255 capped at its maximum of 5,000 words among 1,023 of weight 1, then a
       commit that sets its weight to 1: it spent the allowance it had gathered while capped and
       ended 192.46 quanta over its share in the 64 maps after the commit (6,721 words against
       1,726).
     - high
     - A slot stopped at its maximum gathers later quanta only up to d_s, its deficit when the
       surplus rounds began, and a whole grant of the remaining maximum keeps the rest of its
       allowance up to the same bound, so nothing is banked while a T-CONT is capped.
     - ``fairness_weight_commit`` (0.04 quanta), ``sweep_steady`` unit test
   * - A status record accepted one or two cycles after a strobe that cut the fixed sweep, for a
       slot just behind the sweep, was stored in the status lane that the sweep's last write-back
       had cleared a cycle or two before, and the T-CONT table's lane-owner assertion failed.
     - low
     - No record is lost. The sweep clears the lane of the frame before the pass, which the new
       frame's records share, and it always writes before the intake because the intake wins the
       abandon cycle. The assertion now allows that order only, and a sweep assertion checks that
       a write-back clears no other status lane outside the abandon cycle.
     - ``ploam_abandon``
   * - A T-CONT of weight 7 with a maximum of 32 words and a share of about 30.5 words a frame,
       among T-CONTs of weights 1 to 16 with many low maxima, took its maximum in one map and 24
       to 29 words in the next and ended 97 words behind its share over 64 maps (3.46 quanta).
     - high
     - A slot at its maximum with demand left keeps the excess that the pass offered beyond its
       deficit at the start of the rounds when that excess is larger than the deficit and at most
       half the maximum, and the deficit at the start otherwise. A share just below the maximum is
       then made up in the next frame, while a capped T-CONT never carries more than one pass's
       excess. Keeping every rest up to half the maximum let a capped T-CONT build one over many
       frames and spend it in frames that a quiet window shortens (``fairness_mixed`` 1.34
       quanta), and a bound of one maximum let the weight-255 case above bank its whole maximum.
     - ``fairness_near_grant`` 2 with ``+mixed`` (0.99 quanta), ``fairness_mixed``,
       ``fairness_weight_commit``, the sp and sweep unit tests, which count each case of the rule;
       ``fairness_rates_mixed`` and other populations of ``fairness_near_grant`` still miss (known
       issues)
   * - A minimum grant of 64 above a fair level of about 32 words, 1,024 weight-1 T-CONTs and the
       strobe 500 to 2,000 cycles after ``map_done``: maps fill as little as 84.7%.
     - medium
     - None. Four sizings of the later rounds were tried, and each either missed the fill here or
       lowered fill and fairness elsewhere. The miss is a known issue.
     - ``surplus_held_level`` 1 to 3 (known failing lines)
   * - The burst-extras case above with the strobe 500 to 2,000 cycles after ``map_done``: the
       capped T-CONTs open their bursts first and leave 370 words, too few for a new burst of the
       unlimited T-CONTs behind them, in some maps.
     - medium
     - While the assured sweep leaves an absorber (a slot whose remaining demand and maximum are
       both at least G plus the extras of the largest new burst) with its burst closed and none
       with its burst open, a surplus grant or probe that opens a burst for another slot must leave
       that reserve, or the slot is passed by for want of room. The hold ends at the first grant
       to an absorber. Polling in the next fixed sweep the last slot that a cut or a pass-by left
       filled this population too, but not the first bad map, and it lowered another fill.
     - ``surplus_extras_room`` 1 to 3 (100.000%), ``surplus_reserve``
   * - A fallback map from the deadline of 35,000 with 2N status records arriving from the deadline
       on: each record took a cycle of the T-CONT table ahead of the packer, and the map had no
       ``map_done`` before the next strobe.
     - high
     - The status and hint lanes have an access path of their own, so the intake and the hint
       port write beside the packer and commands, which never use those lanes. The sweeps, which
       read and clear them, still wait for a blind write. The intake's queue, which only covered
       a refused write, went with it.
     - ``fallback_intake`` (sr, co, with hints and other deadlines), ``traffic_fallback``, the
       arbiter proof
   * - Quiet requests refused at the port in every cycle beside malformed QUIET_REQ writes back to
       back, 1.5 rejections a cycle: the two-bit rejection backlog wrapped, the design's assertion
       fired and QUIET_REJECT lost counts.
     - medium
     - The quiet-window table reports the number of rejections of each cycle, 0 to 2, and
       QUIET_REJECT adds it, saturating. A clearing write in a cycle with events leaves the counter
       at their number.
     - ``quiet_reject_flood`` (sr, co, small sizes, with accepted requests among them), the cfg
       unit test
   * - A T-CONT of weight 5 with a maximum of 17 words and G = 16, whose share is its maximum,
       ends a map's rounds with an allowance of 15.06 words and takes nothing. Its maximum caps
       every later map, so the loss is never made up (3.36 quanta behind over 64 maps).
     - high
     - A candidate that fails the minimum-grant test is raised to the smallest record that passes
       once the allowance reaches half of it, and the rest of the record is kept as a debt, so
       deficits are signed. The T-CONT takes 16 words in such a map and loses one word, not 17.
     - ``fairness_at_maximum`` (sr, co), ``fairness_rates_mixed`` 1, 2, 4 and 5 (sr, co)
   * - 1,024 weight-1 T-CONTs with G = 64 and a fair level of about 32 words a frame: most are held,
       the first fresh round steps down to 0 and the later rounds, sized over every open slot,
       hand out only the share of T-CONTs already at G (88.2% of the room). With G = 600 and
       shares of about 111 words, the first map grants the polls only.
     - high
     - The raise above makes the words granted grow with the quantum on average as if every slot
       took its weighted quantum, which is what the sizing assumes. The last fresh round a pass
       can run takes a quantum of at least G, so every slot still held gets its smallest record
       in it and the room does not stay idle.
     - ``surplus_held_level`` 1 to 3, ``surplus_held_first`` (sr, co), ``surplus_share_bound``
       2, 9 and 14 (sr, co)
   * - Overhead 359, 100 T-CONTs capped at 25 words, four unlimited ones behind them: with the
       reserve held, grants on bursts already open took the room below the reserve, and the
       unlimited T-CONTs were passed by with 370 words idle. With the four capped at 387 words,
       one below the reserve, none counted as an absorber and the same room stayed idle.
     - medium
     - An absorber counts the extras of its next allocation with its remainder. While the reserve
       is held, every grant that would leave less than it is cut down to leave it, unless the slot
       can take the whole room, and such a grant ends the hold.
     - ``surplus_absorb_open``, ``surplus_absorb_polled`` (fixed and drawn profiles),
       ``surplus_absorb_none`` (sr, co), ``surplus_extras_room``, ``surplus_reserve``
