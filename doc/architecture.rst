Olivet-DBA microarchitecture
============================

Olivet-DBA keeps everything that scales with T-CONTs or ONUs in two single-port SRAMs and walks
them with a fixed sequence of sweeps after every frame start. Each sweep visits all slots at two
SRAM cycles per slot, one read and one write, with several slots in flight. The grants are
charged against the frame's room as they are made, linked into one list per ONU, and the packer
turns the lists into allocation records. This note explains how the units fit together. What is
seen at the ports is specified in the interface specification, which this note does not repeat.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``olv_seq``
     - frame number, phase sequence, deadline and early-strobe handling
   * - ``olv_cfg``
     - APB registers, counters and interrupt, and ``olv_cfg_cmd``, which holds the command queue
       with its COMMIT markers (``olv_cfg_cmd_queue``), the command engine
       (``olv_cfg_cmd_exec``) and the commit and initialization sweeps (``olv_cfg_commit``),
       with the PLOAMu request table (``olv_cfg_ploam``)
   * - ``olv_mem``
     - the two SRAMs, built from ``olv_ram_sp`` wrappers one lane each, and their arbiters
   * - ``olv_rpt``
     - allocation-status intake (one blind write per record, in the cycle after its arrival), and
       ``olv_rpt_demand``, the demand update used by the fixed sweep
   * - ``olv_sweep``
     - the sweep engine: slot sequencing, T-CONT and ONU fetch, ``olv_sweep_weigh`` (the weight
       times quantum or level product of each slot), ``olv_sweep_charge`` (room and charging,
       burst opening, list linking and write-back, with the fixed and assured steps
       ``olv_gp_fixed`` and ``olv_gp_assured``), ``olv_sweep_round`` (resume pointer and the end
       of a round), and ``olv_sweep_sums``, which gathers the sums that size the next surplus
       round
   * - ``olv_sp``
     - surplus round control, the quantum divider ``olv_sp_div``, and the per-slot DRR steps
       ``olv_sp_stage`` and ``olv_sp_grant`` that the sweep engine calls
   * - ``olv_pk``
     - ONU walk and list walk that produce the records, and the quiet-window table
       ``olv_pk_quiet``
   * - ``olv_emit``
     - record stream, ``map_done`` and ``map_abort``, deadline watch
   * - ``olv_hint``
     - schedule-hint port, co build only

All units take the one configuration struct ``olv_config_t`` from ``olv_pkg``. The SRAM request
and read-data structs and the allocation record are type parameters of every unit that carries
them (``tc_request_t``, ``tc_response_t``, ``onu_request_t``, ``onu_response_t``, ``rec_t``),
bound once from the package in ``olv_dba``. Field widths are
fixed at the largest sizes, and the struct's sizes set the depths and loop bounds, so unit tests
and proofs run the same RTL with 16 slots and 4 ONUs.

Frame sequence
--------------

``olv_seq`` loads the frame number from the framer at every strobe and steps through the phases
drain, commit (when a COMMIT is armed), fixed, assured, surplus and pack. Each unit sees the
phase and a one-cycle start pulse, and answers with a done pulse. The phase engine owns one
SRAM requester at a time: the configuration unit in the initialization and commit phases, the
sweep engine in the sweeps, the packer in the pack and fallback phases.

A rough budget for the worst frame at full size, in cycles:

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles
   * - drain
     - under 100
   * - commit
     - 2,048
   * - fixed and assured sweeps
     - 4,096
   * - a finishing round, four fresh rounds and their divisions
     - 10,400
   * - pack, two cycles per record plus ONU fetches
     - 2,400
   * - intake stealing cycles, one per allocation
     - 1,024
   * - total
     - about 20,000

The measured figure is in the README.

Memories
--------

The T-CONT SRAM has one entry per slot, split into lanes that have their own write enables.
Because the ASAP7 macros have no bit mask, each lane is its own column of macros. The status and
hint lanes (the blind lanes) have an address path of their own, and the other lanes share the
main one, so the SRAM takes up to two accesses per cycle.

.. list-table::
   :header-rows: 1

   * - Lane
     - Written by
   * - shadow configuration
     - command engine
   * - live configuration
     - commit sweep
   * - state (demand, ages, fractions, deficit and its copy at the start of the surplus rounds,
       grant history, this map's grant, list pointer)
     - commit sweep, fixed, assured and surplus sweeps
   * - status record, one per arrival-frame parity
     - intake (blind write), fixed sweep (clears the record it consumed)
   * - hint, one per target map modulo 4 (co build)
     - hint port (blind write), assured sweep (clears the hint it consumed)

Each lane has exactly one writer in any phase. The intake writes the status lane of the current
frame's parity while the fixed sweep clears the other one. The hint port writes the lanes of maps
two to four frames ahead while the assured sweep clears the lane of the next map. Commands write
only shadow lanes, and the commit sweep runs only while the command queue is blocked behind its
COMMIT. So no requester ever reads a value that another requester is about to overwrite, and the
arbiter needs no slot interlock. The assertions in ``olv_mem`` check this.

The ONU SRAM holds one 32-bit word per ONU in a single macro column: the shadow and live ONU
configuration, the per-map list heads and the sweep engine's counted flags (see
`Sums for the next round`_). Keeping the six configuration bits in flip-flops would have cost about
5,000 cells for two 768-bit arrays. Because the word has one write enable, every writer rewrites
the fields it does not own with the values it read: the sweeps write the list heads, the commit
sweep the live copy, and ONU_SET the shadow copy. ONU_SET therefore waits until the sweeps of the
pass have ended, so that no sweep holds a stale copy of the word. Whether an ONU's burst is open in
the map being built is a flip-flop vector, cleared at the start of every fixed sweep, and a second
vector remembers which bursts opened in the fixed sweep. A list head is only read while its open
bit is set, so no stale head survives from an earlier frame.

On the blind path the intake goes ahead of the hint port. The intake is granted whenever it
asks, so every status record is written in the cycle after its arrival and the intake holds no
buffer. A hint waits in the hint port's queue of ``hint_depth`` entries while the intake
writes, and ``hint_ready`` falls when that queue is full. The main path is granted to the phase
engine ahead of commands. With no blind write pending, the main winner's access reaches the blind
lanes too (a read wakes every lane). While one is pending, only the packer and the command engine
can take the main path, because they never touch the blind lanes, and the sweeps wait. So a burst
of status records or hints after a late deadline never holds up the fallback map. A read beside
a blind write returns stale status and hint fields, which the packer and commands ignore.

The RAM wrapper registers each access for a cycle before it reaches the macros, because
one address net drives up to 48 macro pins, and the macro's own output register gives the read
data. So read data reaches logic two cycles after the access, valid in the cycle that rvalid
marks.

Sweep engine
------------

The sweep engine reads slot s in one cycle and writes slot s-k a cycle later, keeping several
slots in flight. Everything that does not depend on the room is computed in the stages between
the read and the charging step: the demand update, the credit sums, the hint, the DRR allowance.
The charging step is sequential in slot order. It computes the extras of the slot (DBRu word,
burst overhead, PLOAMu words), checks the room, makes the allocation, links the T-CONT at the
head of its ONU's list and updates the room and the open vector. Slots on the same ONU often
follow each other, so the ONU head written by one slot is bypassed to the next slot still in
flight.

A T-CONT's list pointer is written with the same state-lane write, and the first T-CONT of an
ONU in a map points at itself to mark the tail.

The charging step takes two cycles per slot, which the SRAM port allows anyway. In the first we
pick the extras from the open bit, subtract them from the room, and set what is left against the
slot's candidate: whether it fits, the room that would be left, and for a surplus slot whether a
cut to the room would still pass the minimum grant. Whether the candidate fits and the room it
leaves come from one subtraction of extras and candidate together, so no select waits between two
carry chains. The open bit is looked up as the slot enters the offer register, a cycle ahead, with
a bypass for the slot that opens the same burst in that cycle, which keeps the 256-way select off
the room loop. The second cycle only chooses among these, so the room loop holds a multiplexer and
no carry chain. The room after an allocation is either the precomputed rest or 0, because an
allocation that does not fit whole (an assured grant cut to the room, or a surplus cut) always
takes all that is left.

For a surplus slot the weight is multiplied by the quantum in the cycle after its T-CONT entry
lands, from registers, and the 24-bit product is registered and queued beside the join queue. A
slot cannot leave the join queue before its ONU entry is back, two cycles after it landed, so its
product is always ready, and the multiplier and the deficit add sit in different cycles. The join
queue holds two slots. A T-CONT read may go out in the cycle a slot leaves it, which keeps one slot
every two cycles. The candidate is the whole-word part of the allowance, capped by the lesser of
the remaining demand and maximum. It passes the minimum-grant test when it is above 0 and either
takes that whole remainder or brings the record to G. We compare it with the words the record still
lacks (G less the data words so far), so no adder sits behind the candidate. A candidate that
fails is raised to the smallest record that passes, the lesser of those words and the remainder,
when the allowance shifted right by 7 bits reaches it, that is at half the record. The rest of the
record becomes a debt, so deficits and allowances are signed 25-bit values. A slot whose candidate
fails and is not raised is held: nothing is granted and the allowance stays in the deficit. For
example, with G = 16, a backlogged weight-1 T-CONT with nothing granted yet, at a quantum of 1,500
(5.86 words), is held in the first round and raised in the second at an allowance of 3,000
(11.72 words), and takes 16 words with a debt of 1,096. A grant that takes the whole remaining
demand keeps only a debt when the record reaches G, and otherwise keeps the lesser of what is left
of the allowance and the grant itself in 1/256 of a word. A grant of the whole
remaining maximum with demand left, and a slot that its maximum has stopped, keep the deficit the
slot had when the rounds began, or the excess of this pass over it when that is larger and at most
half the maximum (see `Surplus rounds`_). A slot of some weight that its demand has stopped keeps its deficit.

Sums for the next round
~~~~~~~~~~~~~~~~~~~~~~~

``olv_sweep_sums`` sees every slot of the assured sweep and the rounds while the slot waits in
the write-back stage. It works out whether the slot stays open for surplus and tests a candidate
against the minimum grant after the raise. In the assured sweep the candidate is c_L, taken from
the deficit plus
the weight times the carried level L, or times level_finish for a slot that an unfinished round has
still to visit (except the slot whose open turn that round will serve with its deficit alone).
After a round it is c(d), taken from the deficit as written alone, because only a slot that passes
at any quantum has its extras set aside for the next round. The grant is added to the record before
the write-back register, so this path starts from registers. The result is registered when the
state write is granted, and the next cycle adds the slot to the sums.

.. list-table::
   :header-rows: 1

   * - Sum
     - Slots counted
     - Sweeps
   * - W, weight sum, and n, its count of slots
     - every slot open after its visit, except one passed by for want of room
     - assured and rounds (n is used after a round only)
   * - E, pending extras
     - every open slot in the assured sweep, and the open slots whose c(d) passes after a round
     - assured and rounds
   * - S, deficit sum
     - every open slot
     - assured
   * - F, words at level L
     - open slots whose c_L passes, adding the allowance A_L, or 256 times the remainder when c_L
       takes it whole (in 1/256 of a word)
     - assured
   * - W_L, weight left short at L
     - open slots with c_L below both remainders
     - assured
   * - E_L, extras at level L
     - open slots whose c_L passes
     - assured

A slot that already has an allocation owes no extras. For the others E and E_L take a DBRu word
for a report-sourced T-CONT and, while the ONU's burst is not open, its overhead and PLOAMu words
once per ONU. The sums that a sweep does not gather stay at 0, and all of them hold from the end
of the sweep until the next one starts.

Counted flags
~~~~~~~~~~~~~

Which ONUs E and E_L have already counted in this sweep is kept in the ONU word rather than in two
256-bit flip-flop vectors with their decoders and 256-way read selects. The word has room beside
the list heads, and the flags only matter while the ONU's burst is closed, when the list heads mean
nothing. Every sweep of a map has its own tag: 0 for the fixed sweep, 1 for the assured sweep and
one more for each round, of which a pass runs at most five (a finishing round and four fresh
ones), so the tags reach 6. A 3-bit ``counted_sweep`` equal to the running tag
says that E has counted the ONU in this sweep, and ``counted_level`` that E_L has too.

.. list-table::
   :header-rows: 1

   * - Slot at the write-back stage
     - ONU write
   * - links the T-CONT (the burst opens or grows)
     - list heads, flags 0
   * - fixed sweep, burst closed, tag other than 0 read
     - list heads as read, flags 0
   * - assured sweep or round, burst closed, slot eligible with a weight
     - list heads as read, the flags with this slot counted
   * - any other
     - none

So every slot writes its ONU word at most once, and the ONU port keeps to one read and one write
per slot. The fixed sweep visits every ONU that the later sweeps of the map visit, because the
live lane does not change within a map, so after it no closed burst holds a tag from an earlier
map. A tag of this sweep can only have come from a slot of this sweep that counted the ONU.

A slot's ONU read goes out when its T-CONT entry lands, and older slots still in flight can write
the same ONU after that read. At most three can: the join queue less one, the charge step and the
write-back stage. A history of the last three flag writes (ONU and flags) is therefore set against
the flags read, just as the list heads are bypassed to the charge step. A flag write finds the
burst closed, and the list heads it writes back are the ones that were read, because only a link
moves them and a link opens the burst. The assertions in ``olv_sweep_sums`` keep the two flip-flop
vectors as a check and compare the extras they give with the ones from the ONU words at every
counted slot.

Surplus rounds
--------------

``olv_sp`` sizes each fresh round before it starts. Quanta, the carried level L and deficits are
all in 1/256 of a word, so the quantum is a 24-bit quotient from a sequential restoring divider
that gives one bit per cycle. The sums that the sizing needs stay in the sweep engine's registers
from the end of one sweep until the next round starts, so ``olv_sp`` reads them there instead of
copying them (the sums are listed under `Sums for the next round`_). In the first cycle it picks
the case and registers it, in the second it loads the divider, and a round starts 29 cycles after
the sweep before it. A later round takes floor(256(R - E + n) / W), where n is the count of slots
in W that the sums keep beside W. Its dividend can pass 24 bits, so the divider gets 25 and the
quotient saturates on overflow. The last fresh round that a pass can run takes at least 256 G
while the room left is G or more, two compares and a select on the quotient before it is
launched, so that a slot held below half its record in the rounds before gets its record and the
room does not stay idle.

The first fresh round of a pass is sized from the assured sweep's sums, and this happens before a
finishing round runs, because the finishing round's sweep clears them. Its quantum then waits in a
register of its own while the finishing round runs with the saved quantum, and it is launched
without a second division once the finishing round has reached slot N-1. The step from L is
signed, so we form F + 256(E_L - R) - 1 in one adder (F is already in 1/256 of a word). Its sign
picks the direction. For a step up its complement is the 256(R - E_L) - F that we divide. For a
step down it is F - 256(R - E_L) - 1 itself, and the quotient of that plus one is the ceiling that
the step needs. One more adder then gives L + q, or L - q - 1 as L + ~q, whose carry out says
whether the step stayed at or above 0. A step down whose quotient does not fit 24 bits gives 0.
Take the second map of the specification's example: F - 256(R - E_L) is 24,192 and W_L is 24, so
the divider gets 24,191 and returns 1,007, and the quantum is 188,408 - 1,008 = 187,400. The
fallback (256(R - E) - S) / W takes S signed, because debts can make it negative.

L is a register, and level_finish (L plus the unfinished round's quantum, or L when no round is
unfinished) comes from the adder that raises L, with no register of its own. Both change only
while rounds run, so the assured sweep reads them stable and registers them before its
multiplier. The first round of a pass sets L to its quantum and each later one adds its own,
saturating, both at the round's start.

Every round visits the slots in index order. When the room stops a round before its last slot,
the unit keeps the round's quantum and an unfinished flag, and the next pass that runs surplus
rounds starts with a finishing round, at the saved quantum as it is, once the first fresh round
has been sized. That sweep still reads every slot from 0. It passes over the slots below the
resume pointer (no grant, no deficit change) but counts them in the next weight sum, and it serves
the open turn at the pointer. So every slot gets one visit per round, whichever pass the round
ends in. Fresh rounds then start from slot 0, and only the first of them offers probes and sets
QUANTUM. The round counter counts fresh rounds only, up to ``max_rounds`` (4), so a finishing
round that grants little costs no fresh round, and the level is set by whichever round a pass
starts with. A round is counted as unfinished from its launch until the sweep reports that it
reached slot N-1, so a round cut off by an abandon is finished in the next pass.

The grant step has four outcomes for an open slot: held below G, granted whole, cut to the rest of
the room, or passed by when not even a record of G (or the whole remainder) fits after the extras.
A passed-by slot writes its allowance back like a held one, moves no pointer and clears its
``again`` bit, so the sums leave it out of the next W, n and E. The room only falls within a pass,
so such a slot could not be served by a later round of it anyway, and keeping its weight and
extras in the next quantum would shrink that quantum for the slots that can use it. A cut
always takes the room to 0, so the rounds end at a cut exactly when they run out of room.

The charge step also keeps room for an absorber, a slot whose remainder plus the extras of its
next allocation reaches the reserve, G plus the largest burst's extras. Its write-back stage notes,
during the assured sweep, whether an absorber was left with its burst closed and whether one has it
open. While only the first holds, the first cycle of the charge step subtracts the registered
reserve from the room left after the extras and the candidate, alongside the fit subtraction, and
compares the remainder plus the extras with the room. A grant that would leave less than the
reserve, to a slot that cannot take the whole room, is cut down to the room less the extras and
the reserve, or passed by when that fails the minimum grant. The cut-down size is registered with
the fit, so the room loop only selects the reserve as the room left. The first surplus grant to a
slot that can take the whole room clears the hold for the pass. The reserve is recomputed one
profile a cycle at the start of each pass, because the overheads and G change only in a commit.

A slot stopped by its maximum with demand left keeps gathering. The stage offers it the same
allowance as an open slot, and the grant step keeps the part of it beyond ``deficit_start`` (the
excess of this pass) when that part is above ``deficit_start`` and at most half the maximum, and
otherwise no more than ``deficit_start``. So a T-CONT whose share lies just below its maximum
takes in the next frame what a frame with a high level offered beyond the maximum, while one that
its maximum caps in every frame never builds a rest beyond one pass. A whole grant of the maximum
with demand left treats what is left of its allowance the same way. The assured sweep copies every
slot's deficit into ``deficit_start`` in the state lane for this, and a debt there counts as 0. The
deficit and its copy take 25 bits each, which bring the state lane to 185 bits, held in macros 128
and 64 bits wide. The excess comes from one
subtractor, and its compares with half the maximum (the live maximum shifted by 7 bits) and with
``deficit_start`` sit beside the existing compare, off the room loop.

The cases that shaped these rules are in the design review, and the measured deviations from the
targets are in the README and the known issues.

Packer and emitter
------------------

The packer finds the next open ONU with a two-level search over the open vector from its current
position (first the group of ONUs, then the ONU within it), fetches its head
and profile, and walks its list at two cycles per record, because the next pointer comes from
registered read data. It keeps the StartTime cursor. The emitter forwards the records with
backpressure, counts them and closes the map. In the fallback phase the packer runs the same walk
from the fixed-sweep heads over the fixed-sweep parts only.

The emitter opens the map at the strobe and latches the deadline that is live then, because a
deadline of one cycle must be watched before the commit phase could change it. It takes cycle 0
of the frame as the strobe cycle: a map still open there, even one whose ``map_done`` falls in
that cycle, is lost and aborted in cycle 1. A deadline abort comes in cycle D+1, so the two never
meet. A reset clears the emitter's queue but not the framer's copy of the records already sent, so
the emitter asserts ``map_abort`` once, in the cycle after its first cycle out of reset (the third
cycle after ``rst_n`` rises). No map can be open that early, because the initialization sweep runs
first.

Configuration
-------------

The command queue holds a few entries. A COMMIT pushed before a strobe is armed by it. In the
drain phase the command engine runs until the last armed COMMIT is at the head of the queue, and
the commit sweep then copies every shadow entry to live, resetting the state of any slot whose
identity changed. The live profile overheads and scheduler parameters are flip-flops copied in
the commit phase's first cycle. A QUIET_REQ write goes to the quiet-window table in its access
phase without a register in between, so that it belongs to the frame of that cycle, as a request
from the activation manager's port does. Both requests of a cycle can be refused, so the table
sends the number of rejections of each cycle (0, 1 or 2) to the configuration unit, and the
QUIET_REJECT counter adds that number.

The PLOAMu table holds a few ONU requests in flip-flops. Requests are armed at a strobe, charged
by the sweep engine when an ONU's burst opens and removed at the next strobe once a map that
carried them was sent. A PLOAM_REQ write enters the table a cycle after its access phase, in step
with the sequencer's strobe, which also comes a cycle late, so a write in the framer's strobe cycle
is not armed by that strobe.

An ONU whose T-CONTs can never open a burst would hold an entry for good. To catch that, the table
watches the fixed sweep's reads on the shared SRAM read buses and notes for each entry whether a
live T-CONT of its ONU that can open a burst and the ONU's live active bit went by. A T-CONT can
open a burst when it is valid and either is report-sourced, has a fixed rate, is monitor-sourced
with a maximum, or in the co build is hint-enabled with a maximum and an assured rate or weight.
This is one small decode of the live entry, shared by all table entries. When the fixed sweep
ends, an armed request that saw neither or only one is withdrawn, unless it was written again after
the strobe. The sweep's ONU reads carry no tag, so the table delays the read address by the read
latency to pair it with the data. This costs two comparators per entry and no SRAM cycle.

Deviations from the original plan
---------------------------------

The plan's slot interlock for read-modify-write requesters was dropped, because the lane split
leaves every lane with one writer per phase. Hints became blind writes into per-target lanes for
the same reason, and they take priority over the phase engine so that a hint is always stored
before the pass of its target map. Credits keep only their fraction between frames, so that
banked credit never takes room from another T-CONT's current guarantee. Every surplus round has
its own weighted quantum, because an unweighted last round hands the remaining room to whichever
T-CONT comes first, and one quantum per pass cannot fill a frame whose weight is mostly capped.
Probes for idle monitor-sourced T-CONTs moved from the fixed sweep to the first fresh surplus
round, so that they never displace a guarantee. A report-sourced T-CONT that still
has demand is polled when its report is two frames old, so that a fresh report arrives before the
old one ages out. The frame number is loaded from the framer at every strobe, so a reset of the
block alone does not shift it.
