Olivet-DBA interface specification
==================================

Olivet-DBA computes the upstream bandwidth map of one XGS-PON OLT port once per 125 us frame.
It serves up to 1,024 T-CONTs on 256 ONUs from one clock at 311.04 MHz, so one cycle is one
upstream word and a frame is 38,880 cycles. This document specifies everything that can be seen
at the ports and registers. It is written so that a transaction-level model built from it predicts
every record of every map. All sizes are in 4-byte upstream words.

Sizes of the configuration
--------------------------

The block is parameterized by one configuration struct. The figures below are those of the
shipped builds. Tests may use smaller powers of two for the T-CONT and ONU counts; every rule
below then holds with N and the ONU count replaced.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Meaning
   * - ``num_tcont``
     - 1,024 (N)
     - T-CONT slots. The slot of an Alloc-ID is Alloc-ID modulo N.
   * - ``num_onu``
     - 256
     - ONU indices 0 to 255
   * - ``frame_words``
     - 38,880 (F)
     - words per frame
   * - ``num_profile``
     - 4
     - burst profiles
   * - ``cmd_depth``
     - 4
     - command queue entries
   * - ``quiet_depth``
     - 4
     - quiet-window table entries
   * - ``ploam_depth``
     - 8
     - PLOAMu request table entries
   * - ``max_rounds``
     - 4
     - fresh surplus rounds per pass, after a finishing round if one runs
   * - ``build``
     - sr or co
     - co adds the schedule-hint port

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 311.04 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``paddr``
     - in
     - 12
     - APB byte address
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB data
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB completion and error
   * - ``fs_strobe``
     - in
     - 1
     - frame start, one cycle
   * - ``fs_frame``
     - in
     - 16
     - number of the frame that starts, valid with ``fs_strobe``
   * - ``st_valid``
     - in
     - 1
     - allocation-status record valid (no ready)
   * - ``st_alloc_id``
     - in
     - 14
     - Alloc-ID of the received allocation
   * - ``st_frame``
     - in
     - 16
     - upstream frame number of the burst
   * - ``st_dbru``
     - in
     - 1
     - a DBRu report was present
   * - ``st_bufocc``
     - in
     - 24
     - reported buffer occupancy in words
   * - ``st_crc_fail``
     - in
     - 1
     - the DBRu failed its CRC
   * - ``st_words``
     - in
     - 16
     - words received in the allocation
   * - ``rec_valid``, ``rec_ready``
     - out, in
     - 1
     - record handshake
   * - ``rec_alloc_id``
     - out
     - 14
     - Alloc-ID
   * - ``rec_start``
     - out
     - 16
     - StartTime in words from the start of the frame
   * - ``rec_grant``
     - out
     - 16
     - GrantSize in words, DBRu word included
   * - ``rec_dbru``
     - out
     - 1
     - DBRu requested
   * - ``rec_ploam``
     - out
     - 1
     - PLOAMu requested
   * - ``rec_profile``
     - out
     - 2
     - burst profile index
   * - ``map_done``
     - out
     - 1
     - the current map is complete, one cycle
   * - ``map_status``
     - out
     - 2
     - with ``map_done``: 1 normal, 2 fallback
   * - ``map_count``
     - out
     - 11
     - with ``map_done``: records in the map
   * - ``map_abort``
     - out
     - 1
     - discard the records of the current map, one cycle
   * - ``qw_valid``, ``qw_ready``
     - in, out
     - 1
     - quiet-window request handshake
   * - ``qw_offset``
     - in
     - 4
     - frames ahead of the current frame
   * - ``qw_words``
     - in
     - 16
     - window length in words
   * - ``qw_rsp_valid``
     - out
     - 1
     - response, one cycle
   * - ``qw_rsp_status``
     - out
     - 2
     - 0 accepted, 1 too late, 2 table full, 3 malformed
   * - ``hint_valid``, ``hint_ready``
     - in, out
     - 1
     - schedule-hint handshake (``hint_ready`` is held low in the sr build)
   * - ``hint_alloc_id``
     - in
     - 14
     - Alloc-ID
   * - ``hint_offset``
     - in
     - 3
     - target frame, frames ahead of the current frame
   * - ``hint_words``
     - in
     - 16
     - expected words
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

Every valid/ready port keeps its payload stable while valid is high and ready is low, and a
transfer takes place in each cycle in which both are high. Apart from a reset, an offered record
is withdrawn without a transfer only in the cycle of ``map_abort``.

Frames and maps
---------------

The downstream framer pulses ``fs_strobe`` at the start of every frame together with the frame's
number on ``fs_frame``. The block loads its frame number from ``fs_frame`` at every strobe, so
its count always agrees with the framer's, also after a reset of the block alone. The cycle of a
strobe is cycle 0 of the new frame and belongs to it.

During frame n the block builds map n+1 and streams its records to the framer, which sends them
at strobe n+1. Map n+1 governs upstream frame n+1. Below, n is the current frame and m = n+1 the
map being built.

An input belongs to the frame in which it is accepted at its port. The pass that runs in frame n
uses exactly:

* the allocation-status records accepted in frame n-1,
* the table changes of every command pushed before the last COMMIT pushed before strobe n, except
  a new map deadline, which takes effect one pass later (see `Deadline and fallback`_),
* the PLOAMu requests accepted before strobe n,
* the hints targeting map m,
* the quiet windows accepted before strobe n.

Nothing accepted after strobe n changes the records of map m.

Outcome of a map
~~~~~~~~~~~~~~~~

A map ends in one of three ways, recorded as the outcome of map m at strobe m:

* normal: ``map_done`` with status 1 before the strobe,
* fallback: ``map_done`` with status 2 before the strobe,
* none: no ``map_done`` before the strobe.

The outcome decides which grants count as sent for reconciliation (see `Demand`_).

Sequence of a pass
------------------

After each strobe the block runs these phases in order over the T-CONT table. A sweep visits
every slot once.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
   * - drain
     - commands up to the last COMMIT pushed before the strobe are executed, and all hints and
       allocation-status records accepted before the strobe are stored
   * - commit
     - only when a COMMIT was pushed before the strobe: shadow tables become live
   * - fixed sweep
     - slots 0 to N-1: demand update, fixed grants and polls
   * - assured sweep
     - slots 0 to N-1: hints and assured grants
   * - surplus
     - a finishing round when a round is unfinished, then up to four fresh rounds, each a sweep in
       slot order
   * - pack
     - records are streamed to the framer, then ``map_done``

Deadline and fallback
~~~~~~~~~~~~~~~~~~~~~

The map deadline D is a scheduler parameter (default 34,000, at most 35,000). If ``map_done``
has not been asserted by cycle D of the frame, ``map_abort`` is asserted in cycle D+1, the
DEADLINE_MISS counter counts, and the block sends the fallback map: the same packing applied to
the fixed-sweep part of every grant only (see `Fallback map`_). Its ``map_done`` carries status 2
and the FALLBACK counter counts. If the fixed sweep has not finished by cycle D, no fallback map
is sent.

A pass runs under the deadline that is live at its strobe. The commit phase comes after cycle 0,
and a deadline as short as one cycle must already be known then, so a deadline that a COMMIT
changes takes effect from the pass after the one that commits it (LIVE_DEADLINE shows the new
value as soon as the commit phase ends).

A strobe that arrives while a map is still being built (no ``map_done`` yet, and not already
aborted at the deadline) abandons it: ``map_abort`` is asserted in the cycle after the strobe
(cycle 1), the MAP_LOST counter counts, and the outcome of that map is none. A ``map_done`` in the
strobe's own cycle comes too late and is followed by ``map_abort`` in the same way. Since a
deadline abort comes in cycle 2 at the earliest, the two kinds of abort never share a cycle. A map aborted
at the deadline with no fallback map has the outcome none and does not count in MAP_LOST. If the
strobe arrives during the commit phase, the commit sweep finishes first, so a commit is never
applied in part, and the next pass starts after it.

A strobe in cycle D+1 finds the map already aborted at the deadline, so the ``map_abort`` in the
strobe's own cycle counts in DEADLINE_MISS and none follows in cycle 1. A strobe abandons a
fallback map that has no ``map_done`` yet like any other map, with ``map_abort`` in cycle 1 and
MAP_LOST. A strobe in cycle D+2, right after the deadline's ``map_abort``, ends the fallback map
before it starts, with no ``map_abort``.

A deadline before the end of the fixed sweep (in the drain, commit or fixed phase) lets the fixed
sweep run to its end, so every slot still gets its demand update, and then ends the pass. A pass
cut short by the deadline after the fixed sweep leaves every slot as far as its assured sweep and
surplus rounds got, which depends on cycle timing. That covers the deficits, the level L (as
set by the rounds that started) and the resume pointer, which can be read back with READ_TCONT,
LEVEL and RESUME (whose bit 16 shows an open turn and bit 17 an unfinished round), and
also the assured-credit fractions, the hints consumed, the probes made (and so the poll ages) and
the SHORTFALL count, which cannot. A pass
abandoned by a strobe leaves each slot as far as its sweeps got. Records that its fixed sweep did
not reach stay stored and are consumed two passes later, where they count in DROP_LATE. Maps after
such a pass are bound by the invariants only.

Records of one map are never interleaved with those of another. After ``map_abort`` the framer
discards every record received since the last ``map_done``. Besides the two aborts above,
``map_abort`` comes once after every reset (see `Reset and initialization`_), so the framer never
holds records of two maps at a ``map_done``.

Configuration
-------------

The driver stages commands in argument registers and pushes them into the command queue. Table
commands write shadow copies. A COMMIT makes all shadow copies live at the next strobe, in the
commit phase, before any sweep of that pass.

* The commands executed before a commit phase are exactly those pushed before the last COMMIT
  that was pushed before the strobe. A command pushed after that COMMIT waits until the commit
  phase has ended, so a write issued after ``commit()`` never goes live with it. Two COMMITs
  pushed in one frame both take effect at the next strobe.
* Commands with no COMMIT ahead of them in the queue execute as soon as the tables are free for
  them (an ONU_SET waits until the sweeps of the current pass have ended). They change shadow
  copies only, which become live at a later commit.
* The T-CONT table, the ONU table, the profile overheads and the scheduler parameters are all
  committed together.

In the commit phase every slot's live copy takes the value of its shadow copy. Where the valid
bit, Alloc-ID, ONU or source changes, the slot's dynamic state is reset (see `State reset`_), so
nothing of a former T-CONT survives in its slot. Changes of rates, maximum, weight or hint enable
keep the state.

Commands
~~~~~~~~

A write to CMD_OP pushes the command with the current argument registers. Argument fields not
named are ignored.

.. list-table::
   :header-rows: 1

   * - Op
     - Name
     - Arguments
     - Effect and result codes
   * - 1
     - TCONT_SET
     - ARG0: Alloc-ID [13:0], ONU [23:16], source [25:24] (0 fixed, 1 report, 2 monitor),
       hint enable [26]. ARG1: fixed rate [23:0]. ARG2: assured rate [23:0]. ARG3: maximum
       [15:0], weight [23:16].
     - BAD_ARG if ONU >= num_onu, source = 3, or maximum < fixed rate rounded up to whole
       words. SLOT_BUSY if the shadow slot is valid with another Alloc-ID. Otherwise the shadow
       slot is written valid with these fields.
   * - 2
     - TCONT_DEL
     - ARG0: Alloc-ID [13:0]
     - NOT_FOUND unless the shadow slot is valid with this Alloc-ID. Otherwise the shadow slot
       is made invalid.
   * - 3
     - ONU_SET
     - ARG0: ONU [7:0], profile [9:8], active [16]
     - BAD_ARG if ONU >= num_onu or profile >= num_profile.
   * - 4
     - PROFILE_SET
     - ARG0: profile [1:0]. ARG1: burst overhead in words [15:0].
     - BAD_ARG if profile >= num_profile.
   * - 5
     - PARAM_SET
     - ARG0: parameter [1:0]: 0 minimum grant, 1 poll interval, 2 map deadline. ARG1: value.
     - BAD_ARG if the parameter is 3, the minimum grant is outside 1 to 65,535, the poll
       interval outside 1 to 255 or the deadline outside 1 to 35,000.
   * - 6
     - COMMIT
     - none
     - marker, result OK when its commit phase ends
   * - 7
     - READ_TCONT
     - ARG0: Alloc-ID [13:0]
     - loads RD_DATA0 to RD_DATA9 from the slot. NOT_FOUND if neither the shadow nor the live
       copy is valid with this Alloc-ID (the data is loaded all the same).
   * - 8
     - READ_ONU
     - ARG0: ONU [7:0]
     - loads RD_DATA0. BAD_ARG if ONU >= num_onu.

Rates are words per frame with 8 fraction bits (a value of 0x000180 is 1.5 words per frame).
Result codes: 0 OK, 1 SLOT_BUSY, 2 NOT_FOUND, 3 BAD_ARG. A command with a result other than OK
changes nothing and counts in CMD_REFUSED. The result of the latest executed command and a count
of executed commands are in CMD_RESULT.

A write to CMD_OP with an op outside 1 to 8, or when the queue holds ``cmd_depth`` entries,
completes with PSLVERR and pushes nothing. The queue accepts commands during the initialization
sweep and executes them after it.

Reset values of the live and shadow parameters: minimum grant 16, poll interval 8, deadline
34,000, every profile overhead 0, every T-CONT and ONU slot invalid and inactive.

Registers
---------

Every access completes with no wait state once the block is out of reset. Registers sit at word
addresses, so an address with bit 1 or bit 0 set is not listed. A read or write of an address not
listed completes with PSLVERR and reads as 0. The write-only CMD_OP, QUIET_REQ and PLOAM_REQ read
as 0. Writes to read-only registers are ignored without error, except where a write is said to
clear. Registers and fields whose reset value is not given reset to 0 (STATUS read done, CMD_ARG0
to 3, RD_DATA0 to 9, MAP_CYCLES and QUANTUM among them).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4F4C5600, bit 0 set in the co build
   * - 0x004
     - STATUS
     - RO
     - [0] initialization done, [1] a COMMIT is queued and not yet applied, [4:2] queue entries,
       [5] read done, [6] read found, [7] APB quiet request busy
   * - 0x008
     - IRQ_STATUS
     - RW1C
     - one sticky bit per event, in the order of the counters below
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - one enable bit per event; ``irq`` is the OR of the enabled status bits, registered, so it
       follows both registers one cycle later
   * - 0x010 to 0x01C
     - CMD_ARG0 to CMD_ARG3
     - RW
     - command arguments
   * - 0x020
     - CMD_OP
     - WO
     - [3:0] op; pushes a command
   * - 0x024
     - CMD_RESULT
     - RO
     - [1:0] result of the latest executed command, [15:8] executed commands modulo 256
   * - 0x028
     - QUIET_REQ
     - WO
     - [3:0] offset, [31:16] words; PSLVERR while the previous APB request is busy
   * - 0x02C
     - QUIET_RESULT
     - RO
     - [1:0] status of the latest APB quiet request, [2] busy
   * - 0x030
     - PLOAM_REQ
     - WO
     - [7:0] ONU; PSLVERR if ONU >= num_onu, or the table is full and the ONU has no pending
       request
   * - 0x034
     - FRAME
     - RO
     - [15:0] current frame number, [17:16] outcome of the latest map (0 none, 1 normal,
       2 fallback)
   * - 0x040 to 0x064
     - RD_DATA0 to RD_DATA9
     - RO
     - results of the latest queued read
   * - 0x068
     - RESUME
     - RO
     - [9:0] surplus resume pointer, [16] its turn is open, [17] a round is unfinished
   * - 0x06C
     - LEVEL
     - RO
     - [23:0] carried level L of the surplus rounds, in 1/256 of a word
   * - 0x070
     - MAP_CYCLES
     - RO, write clears [31:16]
     - [15:0] cycle of the latest ``map_done``, [31:16] highest such cycle since cleared
   * - 0x074
     - QUANTUM
     - RO
     - [23:0] quantum of the first fresh round of the latest pass, in 1/256 of a word per unit
       of weight, 0 if none ran; a pass abandoned before its first fresh round starts leaves it
       as it was
   * - 0x078
     - LIVE_PARAM
     - RO
     - [15:0] live minimum grant, [23:16] live poll interval
   * - 0x07C
     - LIVE_DEADLINE
     - RO
     - [15:0] live map deadline
   * - 0x080 to 0x08C
     - LIVE_OVERHEAD0 to 3
     - RO
     - [15:0] live overhead of each profile
   * - 0x100 to 0x12C
     - counters
     - RO, write clears
     - 16-bit saturating event counters, below

Queued read results. For READ_TCONT: RD_DATA0 holds the shadow Alloc-ID [13:0], ONU [23:16],
source [25:24], hint enable [26] and valid [27]; RD_DATA1 the shadow fixed rate, RD_DATA2 the
shadow assured rate, RD_DATA3 the shadow maximum [15:0] and weight [23:16]; RD_DATA4 to RD_DATA7
the live copy in the same layout; RD_DATA8 the demand [15:0] and the data words granted in the
most recently built map [31:16]; RD_DATA9 the deficit [24:0] in 1/256 of a word, in two's
complement with bits [31:25] copies of bit 24. For READ_ONU: RD_DATA0 holds the
shadow active bit [0] and profile [2:1], and the live active bit [8] and profile [10:9]. Pushing
a read clears STATUS.read done; it is set when the read has executed.

Event counters and interrupt bits, in bit order:

.. list-table::
   :header-rows: 1

   * - Bit
     - Offset
     - Name
     - Counts
   * - 0
     - 0x100
     - DROP_CRC
     - records whose DBRu failed its CRC
   * - 1
     - 0x104
     - DROP_UNPROV
     - records for an Alloc-ID that is not live in its slot
   * - 2
     - 0x108
     - DROP_NOT_REPORT
     - DBRu reports for a T-CONT that is not report-sourced
   * - 3
     - 0x10C
     - DROP_LATE
     - records whose upstream frame is outside the grant history
   * - 4
     - 0x110
     - HINT_REJECT
     - hints with an offset outside 2 to 4
   * - 5
     - 0x114
     - HINT_DROP
     - hints not used at their target map
   * - 6
     - 0x118
     - QUIET_REJECT
     - quiet requests not accepted, from either source
   * - 7
     - 0x11C
     - SHORTFALL
     - fixed or assured grants refused or cut for lack of room
   * - 8
     - 0x120
     - DEADLINE_MISS
     - maps aborted at the deadline
   * - 9
     - 0x124
     - FALLBACK
     - fallback maps completed
   * - 10
     - 0x128
     - MAP_LOST
     - maps abandoned by a strobe
   * - 11
     - 0x12C
     - CMD_REFUSED
     - executed commands with a result other than OK

A clearing write to a counter in a cycle with events leaves the counter at the number of events
of that cycle. That number is 1 for every counter but QUIET_REJECT, which can count 2 in one
cycle, one from each source. An IRQ_STATUS bit whose event comes in the cycle of its W1C write
stays set. In the same way, a write to MAP_CYCLES in the cycle of ``map_done`` leaves that map's
cycle in MAP_CYCLES[31:16].

Allocation-status intake
------------------------

The upstream framer sends one record per received allocation, at most one per cycle, and cannot
be stalled. A record is accepted in every cycle with ``st_valid`` once the block has seen its
first strobe after initialization; before that, records are ignored. Intake never drops a record
for want of cycles.

* A record with ``st_crc_fail`` counts in DROP_CRC and is kept with its DBRu removed, so its word
  count still serves traffic monitoring.
* The buffer occupancy is saturated to 65,535.
* The record is stored for its slot (Alloc-ID modulo N) in the store of its arrival frame's
  parity. A later record for the same slot in the same arrival frame replaces an earlier one.

The fixed sweep of frame n consumes the records that arrived in frame n-1 (see `Demand`_). The
Alloc-ID and source checks happen there.

Each stored record or hint takes one cycle of the status and hint store of the T-CONT table. The
fixed, assured and surplus sweeps and the commit sweep wait for it, because they read or clear
those entries, while the packer and the command engine go on in the same cycle. With up to 2N
status records and 3N hints a frame, the map is complete within 30,000 cycles of the strobe, and
a fallback map from any legal deadline is complete before the next strobe.

Allocation rules
----------------

All arithmetic is exact integer arithmetic on the fields given. A T-CONT is eligible in a pass
when its live copy is valid and the live copy of its ONU is active. Words and demands are 16-bit
and saturate at 65,535. The room R of map m starts at F minus the quiet prefix of m (see
`Quiet windows`_) when the fixed sweep begins and falls by every charge below.

Demand
~~~~~~

Each slot keeps a demand (the data words it may still use in the map being built), a report age,
a poll age and a history of the data words sent to it in the last three maps: h0 for map m-1,
h1 for map m-2 and h2 for map m-3. A T-CONT's data words in a map are its GrantSize less its DBRu
word.

The fixed sweep updates every slot, eligible or not, in this order:

1. The history shifts: h2 takes h1, h1 takes h0, and h0 takes the data words of map m-1 as sent:
   the whole grant if that map's outcome was normal, the fixed-sweep part if fallback, and 0 if
   none.
2. If a record is stored for the slot, it is consumed and removed. If the live copy is not valid
   or holds another Alloc-ID, it counts in DROP_UNPROV and has no other effect. Otherwise its age
   d is n minus its upstream frame, taken modulo 256. If d is not 1 or 2, it counts in DROP_LATE
   and has no other effect. Otherwise it is applied by source:

   * report: a record with a DBRu sets the demand to its buffer occupancy less h0, and less h1
     too when d = 2, floored at 0, and sets the report age to 0. A record without a DBRu has no
     effect.
   * monitor: a DBRu counts in DROP_NOT_REPORT. The word count is compared with g, the data
     words sent in the record's own frame (h1 when d = 1, h2 when d = 2). If g > 0, the demand
     becomes g + max(g / 2 rounded down, minimum grant) when the count is at least g, and the
     count otherwise, and the report age becomes 0. If g = 0 the count is ignored.
   * fixed: a DBRu counts in DROP_NOT_REPORT. The count is ignored.

3. A record that has no effect (a report-sourced record without a DBRu, a monitor record with
   g = 0) counts as not applied. If no record was applied: a report-sourced slot's demand falls by
   h0, floored at 0; a monitor slot keeps its demand; and the report age grows by one, saturating
   at 7. If the report age then exceeds 4, the demand becomes 0.
4. A fixed-sourced slot, and any slot whose live copy is not valid, has demand 0.
5. The poll age grows by one, saturating at 255.

For the invariants, a T-CONT's demand in map m is the larger of its fixed words in m and its
demand as updated here (and raised by a hint, below). A probe counts as a demand of its own size.

Credits
~~~~~~~

Fixed and assured rates accrue per frame with 8 fraction bits. In each pass an eligible slot's
credit is its kept fraction plus its rate, its whole-word part is what the sweep may grant, and
only the fraction is kept for the next frame, whether or not the whole words were granted. A rate
below one word per frame therefore yields a word every few frames, and no credit is banked across
frames beyond the fraction, so banked credit never takes room from another T-CONT's current
guarantee. A slot that is not eligible keeps no fraction and no deficit.

Charging
~~~~~~~~

Every allocation is charged to R when it is made. The first allocation to a T-CONT in a map costs
its data words, plus one DBRu word if it is report-sourced, plus, if it is the first allocation
to its ONU in the map (it opens the ONU's burst), the overhead of the ONU's live profile and 12
more words if the ONU has a PLOAMu request pending (see `PLOAMu requests`_). Later grants to the
same T-CONT in the map cost their data words only. Every allocation to a report-sourced T-CONT
carries a DBRu. Below, the extras of an allocation are its cost less its data words.

An allocation resets the T-CONT's poll age to 0.

Fixed sweep
~~~~~~~~~~~

For each eligible slot, after the demand update: the whole-word part of the fixed credit is the
fixed grant. A report-sourced slot with no fixed grant is polled when its poll age is at least the
poll interval, or when its demand is above 0 and its report age is at least 2. A fixed grant or a
poll is made when its cost fits in R; a poll is an allocation with no data words. A fixed grant
that does not fit is refused whole and counts as a shortfall. A slot whose fixed grant is
refused is not polled. A poll that does not fit is skipped.

Assured sweep
~~~~~~~~~~~~~

For each slot:

1. In the co build, a hint stored for the slot with target map m is consumed and removed. It is
   used if the slot is eligible, hint-enabled and holds the hint's Alloc-ID; then the demand
   becomes the larger of the demand and the hinted words. Otherwise it counts in HINT_DROP.
2. For an eligible slot the assured want is the least of the whole-word part of the assured
   credit, the demand less the data words granted so far, and the maximum less the data words
   granted so far, each floored at 0.
3. If the want is above 0: when R is below the extras, nothing is granted; otherwise the grant is
   the lesser of the want and R less the extras. A grant of 0 makes no allocation. A grant below
   the want counts as a shortfall.
4. The slot joins the weight sum W of the surplus rounds when it is eligible, its weight is above
   0, its demand exceeds its data words granted so far, and its maximum exceeds them too. Such a
   slot is open for surplus. The sums that the assured sweep gathers for the first fresh round
   are given under `Level of the first fresh round`_.

Hinted words beyond the assured credit compete in the surplus rounds like any other demand.

Surplus rounds
~~~~~~~~~~~~~~

The surplus rounds are water filling carried out as deficit round robin. Every quantity of the
rounds is kept in 1/256 of a word: the quantum Q of a round (per unit of weight), the carried
level L, every deficit and every allowance. Quanta and L are 24 bits wide and saturate at
2^24 - 1. Deficits and allowances are signed, 25 bits wide, and saturate at 2^24 - 1 above. A
negative deficit is a debt (see below), never below -128 * 65,535. The weighted quantum w * Q of an
allowance saturates at 2^24 - 1 before the deficit is added to it. Grants are whole words, and the
fractions stay in the deficits.

If any shortfall occurred in the fixed or assured sweep, or R is 0, no surplus round runs and L
keeps its value. Otherwise the pass runs a finishing round when a round is unfinished, and then
up to four fresh rounds. A round visits slots in index order with one quantum. A fresh round
visits every slot from 0 to N-1. A round that the room stopped before its last slot is
unfinished, and the next pass that runs surplus rounds finishes it before anything else: its
first round visits only the slots from the resume pointer P to N-1, at the quantum of the
unfinished round. Slots below P are passed over in that round (no grant, no change to their
deficit). Fresh rounds follow. The round after round r runs when round r reached slot N-1 and
ended with W above 0 and R above 0, and when fewer than four fresh rounds have run in the pass.
The finishing round does not count among the four, because it completes a round that an earlier
pass started, so a pass starts at most four rounds. So each round, whichever pass it ends in,
gives every slot one visit at its quantum (the one exception, a probe that takes the last of the
room, is given below).

Grants of one visit
^^^^^^^^^^^^^^^^^^^

For a visited eligible slot of weight w, with data words so far x, demand D, maximum M and
deficit d, the remaining words are D - x and M - x. The slot's deficit as the assured sweep of the
pass left it, before any surplus round, is d_s. The allowance of the visit is
A = d + w * Q, or d alone for the slot at P in a finishing round when the unfinished round ended
by cutting that slot (its turn is open), because the cut round already added its quantum. The
candidate of an allowance A is c(A) = min(floor(A / 256), D - x, M - x), or 0 when A is
negative. A candidate passes the minimum-grant test when it is above 0 and either x + c >= G, or
c = D - x, or c = M - x. So the minimum grant G is tested on the T-CONT's record in the map, not on
the increment of one round. The smallest record that passes is m = min(G - x, D - x, M - x), or 1
when x >= G. A candidate that fails the test is raised to m when 2 * A >= 256 * m: the T-CONT is
granted its smallest record once its allowance reaches half of it, and the rest of the record
becomes a debt of at most half of it, which later quanta pay back before anything more is
granted. Below, the candidate is the one after this raise, and it passes the test when it was
raised.

* Probe (first fresh round only): a monitor-sourced slot with demand 0, a maximum above 0, no
  allocation yet in this map and a poll age at least the poll interval is offered a probe of
  min(G, M) data words, made when its cost fits in R. A probe does not change the deficit or the
  resume pointer.
* Otherwise, when the slot is open for surplus, with c = c(A):

  * When c does not pass the test, nothing is granted and the deficit becomes A. The T-CONT is
    held: its allowance grows round by round, across frames too, until it reaches half the
    smallest record.
  * When c passes and c plus the extras fits in R, the grant g is c. The allocation is made and P
    becomes the slot after this one (0 after slot N-1).
  * When c passes and does not fit, let g be R less the extras. If R is at least the extras and
    x + g >= G, the slot is cut: g is granted, which leaves R at 0, P becomes this slot, its turn
    is open, and the surplus rounds end here. Otherwise no record of the slot fits in what is
    left, and the slot is passed by for want of room: nothing is granted, the deficit becomes A,
    P does not move, and the round goes on with the next slot.

  After a grant g, the deficit becomes:

  * k(A - 256 * g) when g = M - x and D - x > g (the grant takes the whole remaining maximum and
    demand is left);
  * the lesser of 0 and A - 256 * g when g = D - x and x + g >= G (the grant takes the whole
    remaining demand, and only a debt stays);
  * the lesser of A - 256 * g and 256 * g when g = D - x and x + g < G;
  * A - 256 * g otherwise.

* Otherwise, when the weight is above 0 and the slot's maximum has stopped it with demand left
  (M <= x and D > x), the deficit becomes k(A). Any other slot of weight above 0 keeps its
  deficit, and a slot of weight 0 has its deficit set to 0.

Here k(r) is what a slot at its maximum with demand left keeps of a rest r. With d_s taken as 0
when it is a debt, k(r) is r when r <= d_s. Otherwise the part e = r - d_s is the excess that this
pass offered beyond what the slot carried into it, and k(r) is e when e > d_s and
2 * e <= 256 * M (at most half the maximum), and d_s otherwise.

A T-CONT whose share lies just below its maximum reaches the maximum in frames whose quanta run
high and stays below it in the others. What a high frame offered beyond the maximum is owed to
it, and it takes it in the next frame that falls short. So the excess of one pass is kept, up to
half the maximum, and later quanta of the pass add to it under the same rule. For example, a
T-CONT of weight 8 with a maximum of 32 words and a deficit near 0, at a level that alternates
between 4.28 and 3.63 words per unit of weight, takes 32 words in the high frames and keeps the
2.24 words beyond them. The next frame offers it 29.04 words more, so it takes 31 words there and
keeps the fraction. Only one pass's excess is kept, never the sum of several, because a T-CONT
whose quanta run above its maximum in every frame has its maximum as its share, and a rest built
up over many frames would be taken in a frame whose room a quiet window shortens, ahead of the
others.

A larger excess means that the quanta of the frame go well beyond the maximum, so the maximum is
the T-CONT's share and those quanta are not owed to it. It is then owed what it was owed when the
pass began less what it took beyond the quanta of the pass, and never more, so it keeps the rest
up to d_s. Its share can still lie below its maximum although one frame's grant reaches it (a
maximum of 17 words with G = 16 and a share of 15.4 words a frame is taken whole every few
frames), and then what it carried into the pass and did not use stays owed. A T-CONT whose
record stays below G takes its whole demand only every few frames in the same way, and keeps
what it gathered beyond its grant, up to one more such grant. A T-CONT whose demand a grant has
met in full and at G or more is owed nothing more, and its deficit is cleared, though a debt
stays.

The raise to the smallest record is rounding to the nearest record. A T-CONT whose share of a
frame is below G (say 32 words a frame with G = 64) takes a record of G in about every second
frame and is held in the others, and its deficit stays between minus and plus half a record. Over
many slots the words granted then grow with the quantum on average as if every slot took its
weighted quantum, which is what the sizing of the rounds assumes.

A slot passed by for want of room keeps its allowance for later frames, and the room that it
cannot use goes to the slots after it. Within the pass it does lose that room to them, so a slot
late in the ring can be passed by more often than one early in it. It is left out of W, E and the
count n of the next round (see `Later rounds`_), because the room only falls during a pass and
the slot cannot be served by a later round of it. Room that only slots passed by for want of
room could use stays idle, and it is less than G plus one burst's extras.

So that such room does not stay idle while a slot that could use it waits behind others, we keep a
reserve of G plus the extras of the largest new burst (the largest live profile overhead, 12 PLOAMu
words and one DBRu word). Call an open slot an absorber when its remaining demand and its remaining
maximum, each plus the extras that its next allocation costs (0 after its first allocation in the
map), are both at least the reserve. Such a slot can take a room of the reserve whole. Its burst
counts as open when its ONU's burst is open. Absorbers are judged at their assured visit, with
their burst open or closed as that visit leaves it, and again at each surplus visit, with the
grants made so far. When the assured sweep has left an absorber whose burst was closed and none
whose burst was open, the pass holds the reserve. While R is at least the reserve, a surplus
grant that would leave R below it is cut down to R less its extras less the reserve, and a probe
that would leave R below it is not made, unless the slot can take the whole room: its remaining
demand and its remaining maximum, each plus its extras, are both at least R at its visit. A slot
whose grant cut down this way fails the minimum-grant test, or whose probe is not made, is passed
by for want of room, as above. The hold ends for the pass at the first surplus grant to a slot
that can take the whole room, because its burst is then open and can take the rest of the room
in that round or a later one. For example, with bursts of 360
extra words and G = 16, 100 T-CONTs capped at 25 words on ONUs of their own ahead of four
unlimited ones would leave 370 words without the reserve, too few for an unlimited T-CONT's new
burst. With the reserve of 388 words the last capped T-CONTs are passed by instead, and the first
unlimited one opens its burst and fills the map. The same holds when the four have a maximum of
387 words, since each can take the reserve less its own extras.

The surplus rounds end the moment a grant or a probe brings R to 0. The round then in progress is
unfinished unless that happened at slot N-1, with P where the last grant left it. A probe does
not move P, so when a probe takes the last of the room, a slot held or passed by between that
grant and the probe is visited again by the finishing round. A cut always leaves its round
unfinished, at slot N-1 too. The turn is open from a cut until the finishing round visits the
slot.

A slot that is not eligible has its deficit set to 0. A held report-sourced T-CONT sends no DBRu,
and its report is kept fresh by the poll of the fixed sweep for a demand above 0 and a report age
of at least 2, so its deficit survives the report aging.

Level of the first fresh round
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The carried level L is the sum of the quanta of the rounds of the last pass that ran surplus
rounds, its finishing round included. It stands for the words that a T-CONT of weight 1 that
nothing capped is offered in one map. A finishing round serves only the slots from P on, so a
slot below P had that round's share in the pass before. L is 0 after reset, and it is set when
each round starts: the first round of a pass sets L to its own quantum, and each later round adds
its quantum. A pass that runs no surplus
round leaves L unchanged. The first fresh round starts from L, so that under a steady population
it lands at or near the fair level in one step.

For every slot that joins W, the assured sweep gathers six sums in slot order:

* W, the sum of the weights.
* E, the pending extras of every slot that joins W: one DBRu word if it is report-sourced and has
  no allocation yet in this map, and, for the first slot of an ONU to join W while that ONU's
  burst is not open, the overhead of the ONU's live profile plus 12 words if the ONU has a PLOAMu
  request pending.
* S, the sum of the deficits d (in 1/256 of a word).
* The candidate at level L, c_L = c(A_L), with A_L = d + w * L, or d + w * (L + Q_f) for a slot at
  or past P when a round is unfinished with quantum Q_f, except for the slot at P when its turn is
  open. So c_L is what the slot would take by the end of the first fresh round if that round's
  quantum were L.
* F, in 1/256 of a word, the sum over the slots whose c_L passes the minimum-grant test of
  min(max(A_L, 256 * c_L), 256 * min(D - x, M - x)). A slot that level L leaves short adds its
  allowance with its fraction, so that the step below does not overshoot the room by the
  whole-word rounding of every such slot, and a raised one adds its record.
* E_L, the extras, counted as for E, of only the slots whose c_L passes the test (the overhead of
  an ONU once, for its first such slot).
* W_L, the sum of the weights of the slots with c_L below both D - x and M - x, whom level L
  leaves short.

E and E_L saturate at 65,535. W, W_L, S and F are kept in full. With R as the assured sweep left
it, the quantum of the first fresh round is:

* L + floor((256 * (R - E_L) - F) / W_L) when L > 0, W_L > 0 and 256 * E_L + F <= 256 * R (a
  step up);
* L - ceil((F - 256 * (R - E_L)) / W_L), floored at 0, when L > 0, W_L > 0 and
  256 * E_L + F > 256 * R (a step down);
* L when L > 0, W_L = 0 and 256 * E_L + F <= 256 * R;
* otherwise (L = 0, or W_L = 0 and 256 * E_L + F > 256 * R) floor((256 * (R - E) - S) / W),
  floored at 0, or 0 when W = 0.

While no T-CONT is held below G, the words granted as a function of the quantum are concave, so
both steps land at or below the room, apart from whole-word rounding, which the later rounds
absorb. A T-CONT held below G takes nothing until its allowance reaches half its smallest record
and then takes the whole record, so where many are held the steps land near the room only on
average, and the later rounds take up the difference. The first fresh round has this quantum
also after a finishing round, whose grants F already counts.

Later rounds
^^^^^^^^^^^^

Every fresh round after the first has Q = floor(256 * (R - E + n) / W), with R - E + n taken as 0
when E exceeds R + n, from the R, W, E and n that the round before it left. The last fresh round
that a pass can run (fresh round ``max_rounds``, the fourth in the shipped builds) has at least
Q = 256 * G when it is not the first and the round before it left R at G or more, so that every
open slot can take at least its smallest record in it, and the room does not stay idle while
slots are held. With less room than G only slots whose records already reach G could use it, and
a larger quantum would only give allowance to slots that the room cannot serve. That round
gathers W
and n over the slots that are open for surplus after their visit, except a slot passed by for want
of room in that visit (passed-over slots of a finishing round count with their state unchanged):
W is the sum of their weights and n their number. It gathers E over those of them whose candidate
c(d) on their deficit d alone, as it stands after the visit, passes the minimum-grant test (after
the raise): one
DBRu word if the slot is report-sourced and has no allocation yet in this map, and, for the first
such slot of an ONU whose burst is not open, its overhead plus 12 words if a PLOAMu request is
pending. W, n and E saturate as the sums of the first fresh round do (E at 65,535).

A slot's whole-word grant falls short of its weighted quantum by less than a word, so a round sized
to hand out only R - E words would leave up to a word a slot idle. Under equal weights the
deficits carry equal fractions, and such a round can leave the room untouched. The n words let
every slot round up, so the room usually runs out before slot N-1, and the slots after the last
grant get their visit in the finishing round of the next pass.

A slot counted in E passes at any quantum, so E sets room aside only for bursts that the next
round will open. A slot held below G is left out, because the next round's quantum is not known
when the slot is visited and is usually far smaller than the round's own. Setting its extras aside
would leave that room idle when the slot stays held, and a burst that it does open is paid from
the room, with a cut if the room runs out.

Example
^^^^^^^

Take 1,024 backlogged slots of weight 1 with no guarantee, slots 0 to 999 with a maximum of 10
words and slots 1,000 to 1,023 uncapped, 256 bursts of 40 overhead words and a DBRu each,
G = 16 and F = 38,880.

The first map after reset has L = 0, so round 1 has E = 11,264, S = 0 and
Q = floor(256 * 27,616 / 1,024) = 6,904 (26.97 words). A capped slot takes its 10 words and keeps
a deficit of 0, its deficit when the rounds began, since the excess of the pass (16.97 words) is
above half its maximum. An uncapped one takes
26 and keeps a deficit of 248. The round spends 11,264 words on extras, 10,000 on the capped
slots and 624 on the others, and leaves R = 16,992 with W = 24, n = 24 and E = 0. Round 2 has
Q = floor(256 * 17,016 / 24) = 181,504 (709 words). Each uncapped slot's allowance is 181,752, so
slots 1,000 to 1,022 take 709 words each and slot 1,023 is cut to the 685 words left. It keeps a
deficit of 6,392 with its turn open, and round 2 is unfinished. L is now 188,408.

The second map sizes its first fresh round at level L. The capped slots take their whole
maximum at that level and add 2,560 each to F. The
uncapped ones are short, at A_L = 248 + 188,408 = 188,656, except slot 1,023, whose open turn
gives it A_L = 6,392 + 188,408 = 194,800. So F = 2,560,000 + 23 * 188,656 + 194,800 = 7,093,888,
E_L = 11,264 and W_L = 24. F exceeds 256 * (R - E_L) = 7,069,696 by 24,192, and the step down
gives Q = 188,408 - 1,008 = 187,400. The finishing round then visits slot 1,023 alone, which takes
24 words on its deficit of 6,392 and opens its burst. Round 1 grants 10 words to each capped slot
and 733 to each uncapped one and fills the frame exactly at slot N-1. L is now
181,504 + 187,400 = 368,904, and the third map steps down from it to Q = 187,904. From then on F
meets the room exactly, every uncapped slot takes 734 words in one round and the quantum stays at
L = 187,904.

Fairness and fill
^^^^^^^^^^^^^^^^^

A T-CONT's weighted share of the surplus is its max-min fair share. Every T-CONT whose demand and
maximum allow it gets the same number of words per unit of weight, and one that its demand or
maximum stops below that level gets exactly what it can take. One quantum of a T-CONT is the
larger of its weight times the largest round quantum of the frames measured and G, since a record
below G is held back. Over 64 overloaded frames of a steady population every T-CONT stays within
one quantum of its share.

Call the words of a map not spent on overhead or quiet windows its data room. Every overloaded
map, the first after a commit included, grants at least 99% of its data room, whatever the weights
and maxima, when all of the following hold:

* The minimum grant plus one burst's extras is below 1% of the data room, or the assured sweep
  leaves an absorber (see `Grants of one visit`_). Without one, a slot passed by for want of room
  can leave that much unused.
* The first fresh round steps from the carried level L, or, when it starts from zero, four fresh
  rounds of water filling reach the level. It starts from zero in the last case of the quantum
  under `Level of the first fresh round`_: while L is 0, as it is after a reset until a round with
  a quantum above 0 has run, and when no T-CONT is left short at L and the words at L do not fit
  in the room. From zero each fresh round can stop at one more group of nested maxima, so maxima
  nested in more groups than there are rounds leave room idle that a later round would have
  filled.

The resume pointer is 0 after reset, with no round unfinished. The quantum of the first fresh
round is shown in QUANTUM and the level L in LEVEL.

The minimum grant applies to surplus grants and probes only, and a surplus grant is tested on the
T-CONT's record in the map. Fixed and assured grants are sized by credit, demand, maximum and
room alone.

Burst lists and fallback parts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ONU's allocations in a map are kept in the reverse order of their first allocation: the
T-CONT allocated last comes first in its burst. A slot's fixed-sweep part is what the fixed
sweep gave it (fixed words or a poll); the fixed-sweep parts of an ONU form the tail of its list.

PLOAMu requests
~~~~~~~~~~~~~~~

A write of PLOAM_REQ records a request for the ONU in a table of ``ploam_depth`` entries. A request
for an ONU that already has one is merged with it. A write whose access phase falls in a strobe's
cycle is judged against the table as it was before that strobe retired any entry, and counts as
written after that strobe. A request written in the cycle of a strobe that retires its ONU's
charged entry stays as a new pending request. A request is pending for a pass when it was written before the pass's
strobe. When a pending request's ONU opens its burst in a pass, the 12 PLOAMu words are charged and
the burst's first record carries PLOAMu. The request is removed at the next strobe if that map's
outcome was normal, or fallback with the burst opened in the fixed sweep; otherwise it stays
pending for the next pass.

Under the allocation rules a T-CONT can open a burst only when it is eligible and one of these
holds:

* it is report-sourced, since the fixed sweep polls it once its poll age reaches the poll
  interval;
* its fixed rate is above 0 (the maximum does not cap a fixed grant, and TCONT_SET refuses a
  maximum below the fixed rate rounded up);
* it is monitor-sourced and its maximum is above 0, since it is then probed;
* in the co build, it is hint-enabled, its maximum is above 0, and its assured rate or its weight
  is above 0, since a hint can then give it demand for an assured or surplus grant.

Any other T-CONT is never allocated, so a request whose ONU has no T-CONT that can open a burst is
withdrawn rather than left to hold its entry. When the fixed sweep of a pass has run to its end,
every request pending for that pass is removed if its ONU has no T-CONT that can open a burst in
the pass, as the tables stand after the pass's commit phase. An ONU that is not active in the live
table has none. A fixed sweep that a strobe abandons removes nothing. A request written after the
pass's strobe is not removed in that pass, also when it was merged with a pending one; it is
pending for the next pass and judged there. The removal is not counted, because the driver can
tell it from its own tables.

The removal takes effect before the pass's ``map_done``, normal or fallback, so a PLOAM_REQ write
after that ``map_done`` is judged against the table without the removed requests. Whether a write
between the strobe and that ``map_done`` finds them removed is not specified, and neither is it in
a pass that ends without ``map_done``, where the removal may not happen at all. A request that a
pass did not remove is judged again in the next pass it is pending for. For example, with ONU 100
active and its only T-CONT valid, a request for it written in frame n, then ONU_SET of ONU 100
inactive and COMMIT in the same frame, is pending for pass n+1, whose commit phase makes ONU 100
inactive, and it is gone by the ``map_done`` of that pass. The same holds when ONU 100 stays active
and its only T-CONT is fixed-sourced with a fixed rate of 0 and no hint enable.

Packing
-------

The packer walks the ONUs in index order and places one burst for each ONU that has at least one
allocation in the map. The cursor starts at the quiet prefix of map m. For an ONU's burst, the
first allocation starts at the cursor plus the overhead of the ONU's live profile, plus 12 if the
burst carries PLOAMu. Each record's StartTime is where the previous record of the burst ends
(StartTime plus GrantSize), and the cursor moves to the end of the burst's last record.

Each record carries the T-CONT's Alloc-ID, its StartTime, GrantSize (data words plus one DBRu word
for a report-sourced T-CONT), DBRu set for a report-sourced T-CONT, PLOAMu on the burst's first
record when the burst carries it, and the ONU's live profile. Records leave in burst order and in
list order within a burst. ``map_done`` follows the last record with the record count. A map with
no allocation has ``map_done`` with count 0.

Fallback map
~~~~~~~~~~~~

The fallback map is packed in the same way from the fixed-sweep parts only: an ONU is placed when
its burst opened in the fixed sweep, its records are its T-CONTs' fixed-sweep parts in list
order, GrantSize is the fixed words plus the DBRu word, and PLOAMu is set when it was charged in
the fixed sweep. StartTimes are recomputed, so the fallback map is packed as tightly as the normal
one. The fixed sweep's charges cover exactly this map, so it always fits.

Quiet windows
-------------

A quiet-window request names an offset k and a length L. Accepted in frame n, it covers the first
min(L, F) words of frame n+k, then the first min(L - F, F) words of frame n+k+1, and so on until L
words are covered. The quiet prefix of a map is the largest part that any accepted window covers
in that map's frame, or 0. Windows do not add up.

A request is answered, in this order of checks: too late when k is below 2, malformed when L is
0, table full when ``quiet_depth`` windows are held, and accepted otherwise. A window is held from
its acceptance until the strobe of the last frame it covers. A request in a strobe's cycle is
checked after that strobe has released windows. Requests come from the activation
manager port and from QUIET_REQ. When both arrive in one cycle the port's request is taken first.
The port answers one cycle after the handshake; an APB request is answered in QUIET_RESULT
within a few cycles. Every request not accepted counts in QUIET_REJECT, so a cycle in which both
sources are refused adds 2.

When a quiet prefix leaves less room than a burst's overhead and first allocation, no burst is
placed in that frame and any fixed grant counts as a shortfall.

Schedule hints
--------------

In the co build a hint names an Alloc-ID, an offset k and a word count. Accepted in frame n with
k from 2 to 4, it is stored for map n+k in one of four stores per slot, chosen by n+k modulo 4,
replacing any hint there. Any other offset counts in HINT_REJECT and stores nothing. The assured
sweep of map n+k consumes it (see `Assured sweep`_). ``hint_ready`` is high from the first strobe
after initialization on, except in two cases. Under hint traffic at one per cycle it can fall for
at most 8 cycles in a row. Allocation-status records are stored ahead of hints, so a run of
records accepted one per cycle can hold ``hint_ready`` low for the whole run and at most 8 cycles
after its last record. A hint is never held long enough to miss its target map. Hints count
against the limit given under `Allocation-status intake`_. A hint's effect
on the demand lasts until the next report reconciles it, so a hint that overshoots the later
report leaves a demand of 0, never a negative one.

State reset
-----------

After a reset and wherever a commit changes a slot's identity, the slot's state is: demand 0,
report age 0, poll age equal to the slot's three low bits (so that T-CONTs provisioned together
are first polled in different frames), fractions, deficit and history 0, and no grant. After a
reset the slot also holds no stored record and no stored hint. A commit leaves stored records and
hints alone: they are checked against the live Alloc-ID when they are consumed, so a record or
hint for a former T-CONT of the slot is dropped there.

Reset and initialization
------------------------

``rst_n`` resets the whole block, which has one clock domain; it is synchronized inside, so the
block leaves reset two cycles after ``rst_n`` rises. Reset returns every register to its default,
abandons any map in progress, clears the quiet-window and PLOAMu tables and starts the
initialization sweep, which writes every T-CONT slot (N cycles) and every ONU slot to its reset
state. From the moment ``rst_n`` falls until the block has left reset no port takes a transfer:
``pready``, ``rec_valid``, ``qw_ready`` and ``hint_ready`` are low, and ``st_valid`` and
``fs_strobe`` are ignored. When ``rst_n`` is low from power-up, this holds from the first rising
edge of ``clk``.

The framer does not see the block's reset and may hold records of the map that the reset cut, so
the block asserts ``map_abort`` once as it leaves reset. Counting the rising edges of ``clk`` from
the first one at which ``rst_n`` is high (edge 1), the block leaves reset at edge 2 and
``map_abort`` is high for the one cycle from edge 3 to edge 4, so it is sampled high at edge 4
only. It comes after every reset, whether or not records were sent, and counts in no counter. A
reset that starts again before that edge gives one ``map_abort``, after its own release. During
the initialization sweep APB accesses complete normally and commands queue, records are ignored
and strobes produce no map. ``qw_ready`` and ``hint_ready`` stay low until the first strobe after
initialization, because the frame that a request belongs to is known only from then on.
``qw_ready`` rises in the cycle after that strobe and stays high. STATUS bit 0 is set when the
sweep ends. The first strobe after that loads the frame number and starts a pass, whose previous
map outcome is none.

Invariants
----------

Every map satisfies:

1. The quiet prefix plus, over all bursts, overhead, PLOAMu words and GrantSizes is at most F.
2. No two records overlap, and no record starts before the quiet prefix plus its burst's
   overhead.
3. Each ONU's records are contiguous, in one burst.
4. No T-CONT's data words exceed the lesser of its demand and its maximum.
5. When any T-CONT's fixed or assured grant is refused or cut, no T-CONT receives surplus.

A T-CONT that receives surplus in a map holds data words of at least the minimum grant in that
map, counting its fixed and assured words, unless its last surplus grant took its whole remaining
demand or maximum. A later round can therefore add a single word to a record that already holds
the minimum grant.
