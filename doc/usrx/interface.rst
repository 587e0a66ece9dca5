Upstream burst receiver interface specification
===============================================

The upstream burst receiver (``olv_usrx``) takes the descrambled words of XGS-PON upstream bursts
from the PHY adaptation, decodes their RS(248,216) codewords, parses each FS burst with the
descriptors that the OLT's upstream scheduler pushed for it, and delineates the XGEM frames of
every allocation. It hands out XGEM frames, one allocation-status record per descriptor, PLOAMu
messages, one report per burst and counters. It runs on one clock at 311.04 MHz, one 32-bit
upstream word per cycle, and never applies backpressure to the PHY side.

This document specifies everything that can be seen at the ports and registers. A model built
from it predicts every output transfer and every counter. Delineation, PLOAM MIC checks,
decryption and reassembly of fragmented SDUs are left to other blocks: the key index and LF bit
are passed on untouched.

Sizes of the configuration
--------------------------

The block is parameterized by one configuration struct. The shipped values are below. Tests may
use smaller queue depths; every rule below holds with the figures replaced.

============== ======= ======================================================================
Field          Value   Meaning
============== ======= ======================================================================
num_onu        256     ONU-IDs 0 to 255 have per-ONU counters
desc_depth     32      descriptors held between push and the status record
burst_depth    8       complete bursts waiting for their PHY event
token_depth    32      PHY events waiting for the parser
ploam_depth    4       PLOAMu messages waiting at the PLOAMu port
buf_depth      512     words of the delay buffer
ring_depth     8       decoded codewords waiting for readout
counter_w      32      width of every global and per-ONU counter, which saturates at
                       2^counter_w - 1
============== ======= ======================================================================

Ports
-----

Every port is synchronous to ``clk`` except ``rst_n``. Widths are in bits.

================== === ===== ===============================================================
Port               Dir Width Meaning
================== === ===== ===============================================================
clk                in  1     311.04 MHz clock
rst_n              in  1     asynchronous reset, active low
psel               in  1     APB select
penable            in  1     APB enable
pwrite             in  1     APB write
paddr              in  12    APB byte address
pwdata             in  32    APB write data
prdata             out 32    APB read data
pready             out 1     APB ready
pslverr            out 1     APB error
irq                out 1     interrupt, high while any enabled cause is pending
desc_valid         in  1     descriptor offered
desc_ready         out 1     descriptor taken when both are high
desc_alloc_id      in  14    Alloc-ID of the allocation
desc_onu_id        in  10    ONU-ID of the burst
desc_grant         in  16    GrantSize in words, the DBRu word included
desc_dbru          in  1     the allocation begins with a DBRu word
desc_ploam         in  1     the burst carries a PLOAMu message (first descriptor only)
desc_fec           in  1     the burst is FEC-encoded (first descriptor only)
desc_frame         in  16    upstream frame number of the burst
desc_start_time    in  16    StartTime of the burst
desc_last          in  1     last descriptor of the burst
phy_valid          in  1     phy_data holds a word
phy_data           in  32    word; bits 31:24 are the first byte on the line
phy_start          in  1     phy_data is the first word of a burst
phy_lost           in  1     an expected burst was not found
phy_frame          in  16    upstream frame number, with phy_start or phy_lost
phy_start_time     in  16    StartTime, with phy_start or phy_lost
xg_valid           out 1     XGEM frame beat
xg_sof             out 1     first beat of a frame
xg_eof             out 1     last beat of a frame
xg_data            out 32    payload word
xg_bytes           out 3     valid bytes of the word: 4 except on the last beat, 0 for no data
xg_err             out 1     on the last beat: the frame is damaged
xg_pli             out 14    header field PLI, on every beat of the frame
xg_key_index       out 2     header field key index
xg_port_id         out 16    header field XGEM Port-ID
xg_options         out 18    header field options
xg_lf              out 1     header field LF
xg_alloc_id        out 14    Alloc-ID of the allocation that carried the frame
xg_onu_id          out 10    ONU-ID of the burst
st_valid           out 1     allocation-status record
st_alloc_id        out 14    Alloc-ID
st_frame           out 16    upstream frame number of the burst
st_dbru            out 1     a DBRu word was received
st_bufocc          out 24    BufOcc of the DBRu word
st_crc_fail        out 1     the DBRu word failed its CRC-8
st_words           out 16    received words of the allocation
pl_valid           out 1     PLOAMu word offered
pl_ready           in  1     PLOAMu word taken when both are high
pl_data            out 32    PLOAMu word
pl_first           out 1     first word of a message
pl_last            out 1     twelfth word of a message
pl_onu_id          out 10    ONU-ID of the burst
pl_err             out 1     the message has a word of a damaged codeword
br_valid           out 1     burst report
br_onu_id          out 10    ONU-ID of the burst
br_frame           out 16    upstream frame number of the burst
br_start_time      out 16    StartTime of the burst
br_ind             out 9     Ind field of the corrected FS header, 0 if none
br_outcome         out 3     outcome, below
br_bip_errors      out 6     bit positions in error in the BIP-32 check
br_cw_count        out 16    codewords decoded
br_cw_corrected    out 16    decoded codewords with at least one symbol corrected
br_cw_failed       out 16    codewords that could not be corrected
br_symbols         out 16    symbols corrected
br_hec_failures    out 16    XGEM headers that failed their HEC
================== === ===== ===============================================================

The status record ports carry exactly the fields of the allocator's allocation-status input, in
its order, so ``st_*`` connects to it directly. The valid-only outputs (``xg_*``, ``st_*``,
``br_*``) have no backpressure. ``desc_*`` and ``pl_*`` are valid/ready: a transfer takes place in
each cycle in which both valid and ready are high, and an offer, once made, holds its payload
until taken.

Line format
-----------

A word is four bytes, and bits 31:24 are the first byte on the line. Within a byte, bit 7 comes
first. Every length below is in words.

Codewords
~~~~~~~~~

An FS burst with FEC is cut into codewords of 54 data words followed by 8 parity words. The last
codeword of a burst holds the remaining data words, from 1 to 54, followed by 8 parity words. A
burst of D data words therefore takes D + 8 * ceil(D / 54) words on the line. Without FEC the
burst is its D data words.

The code is RS(248,216) over GF(2^8) with the field polynomial x^8 + x^4 + x^3 + x^2 + 1. Its
generator has the roots alpha^0 to alpha^31, where alpha is a root of the field polynomial
(alpha = 0x02), so the parity symbols are the remainder of the data polynomial times x^32
divided by the generator. The first byte of a codeword on the line is its highest-degree symbol.
A shortened codeword is the full codeword with zeros ahead of it.

Every codeword is decoded to the unique codeword within 16 symbol errors, or fails when there is
none. A received word whose syndromes are not all zero never passes as a codeword with nothing
corrected. A corrected codeword has its data words corrected. A failed codeword is passed on as it was
received and its data words count as damaged. Parity words are never passed on.

FS burst
~~~~~~~~

The data words of a burst are, in order:

1. The FS header (one word).
2. The PLOAMu message (12 words), when the first descriptor of the burst has ``desc_ploam`` set.
3. One allocation per descriptor, in descriptor order, each of exactly its GrantSize words. When
   the descriptor has ``desc_dbru`` set and its GrantSize is at least 1, the first word of the
   allocation is its DBRu word. The other words are its payload.
4. The FS trailer (one word).

So D = 2 + 12 * ploam + the sum of the GrantSizes.

The FS header holds the ONU-ID in bits 31:22, Ind in bits 21:13 and HEC in bits 12:0.

The DBRu word holds BufOcc in bits 31:8 and a CRC-8 in bits 7:0. The CRC-8 has the generator
x^8 + x^2 + x + 1, starts from zero, has no final inversion and runs over the three BufOcc bytes,
most significant bit first.

The FS trailer is BIP-32: the XOR of every earlier data word of the burst (header, PLOAMu, DBRu
and payload words). The receiver XORs every data word of the burst, the trailer included, as it
leaves the RS decoder (before any HEC correction), and the number of ones in the result is the
burst's BIP error count.

XGEM frames
~~~~~~~~~~~

The payload words of each allocation carry XGEM frames back to back, starting with its first
payload word. A frame is a two-word header followed by ceil(PLI / 4) payload words; the last word
is padded with bytes of no meaning. The 64-bit header holds:

============ ======= ===========================================
Field        Bits    Meaning
============ ======= ===========================================
PLI          63:50   payload length in bytes
key index    49:48   passed on
Port-ID      47:32   XGEM Port-ID
options      31:14   passed on
LF           13      last fragment, passed on
HEC          12:0    header error control
============ ======= ===========================================

Bits 63:32 are the first header word. A frame whose Port-ID equals the IDLE_PORT register
(0xFFFF after reset) is an idle frame.

Header error control
~~~~~~~~~~~~~~~~~~~~

Both headers use the same 13-bit HEC. Its bits 12:1 are a BCH code with the generator
g(x) = x^12 + x^10 + x^8 + x^5 + x^4 + x^3 + 1 and bit 0 is a parity bit. Take the header's bits
above the HEC (51 bits for an XGEM header, 19 for an FS header) as a polynomial whose highest bit
is its highest-degree coefficient, multiply it by x^12 and divide by g(x): the remainder is HEC
bits 12:1, with x^11 in bit 12. The parity bit makes the number of ones in the whole header even.

The receiver corrects every pattern of one or two bit errors anywhere in the header, the parity
bit included, and detects every pattern of three. A header that cannot be corrected fails its
HEC. Whatever the received pattern, the receiver corrects at most two bits, and only when the
corrected header is a valid codeword whose flipped bits all lie within the header.

Descriptors and events
----------------------

Bursts and descriptors
~~~~~~~~~~~~~~~~~~~~~~

The scheduler pushes one descriptor per allocation, in the order of the allocations on the line.
A burst is a run of descriptors that ends with ``desc_last``, and its GrantSizes add up to at
most 38,880 words. It can have any number of descriptors. Its key is the frame number and
StartTime of its first descriptor. The ONU-ID, ``desc_ploam`` and ``desc_fec`` of the burst are
also taken from its first descriptor and are ignored on the others. A GrantSize of 0 is an
allocation with no words. Bursts are pushed in key order, ahead of their events.

``desc_ready`` is low during reset, while ``desc_depth`` descriptors are held and while
``burst_depth`` complete bursts wait for their events. A descriptor is held from its push until
its allocation has been parsed, which is at most 8 cycles before its status record is emitted.
So a descriptor taken in cycle c never finds more than ``desc_depth`` descriptors that were taken
up to cycle c and whose records are not out by cycle c + 8. The queue drains behind the decoder,
and a scheduler must not rely on ``desc_ready`` rising at a particular cycle.

Events
~~~~~~

The PHY adaptation gives one event for every burst that it was told to expect, in time order:

* A start: ``phy_start`` with ``phy_valid`` and the first word of the burst.
* A lost burst: ``phy_lost``, in a cycle without a valid word.

Both carry the burst's key on ``phy_frame`` and ``phy_start_time``. ``phy_start`` and ``phy_lost``
are never high together, and ``phy_valid`` is low in the cycle before a start.

Frame numbers compare modulo 2^16 over half their range: frame a is older than frame b when
(b - a) modulo 2^16 lies between 1 and 32,767. Keys compare by frame, then by StartTime.

Matching
~~~~~~~~

Each event is matched against the complete bursts waiting, oldest first, as they stood before the
cycle of the event (a descriptor pushed in the same cycle is not yet waiting):

1. Every waiting burst whose key is older than the event's is missed. Its descriptors get empty
   status records and it gets a report with outcome missed.
2. If the next waiting burst has the event's key, the event is matched to it. A start is then
   received with that burst's descriptors. A lost event gives the burst empty status records and
   a report with outcome lost.
3. Otherwise the event is undescribed. It is counted and a start's words are dropped. It has no
   status record and no report.

A burst whose last descriptor has not yet been pushed is not waiting, and an event for it is
undescribed.

Bursts longer than the queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver parses a burst only with all its descriptors held, and it holds at most
``desc_depth``. A burst of more than ``desc_depth`` descriptors is therefore dropped. The receiver
knows it is such a burst when it takes the burst's ``desc_depth``-th descriptor and ``desc_last``
is low on it. Then:

* Every descriptor of the burst, those already taken and those still to come up to the one with
  ``desc_last``, gets an empty status record. The burst gets one report with outcome missed, with
  the key and ONU-ID of its first descriptor and every count 0. Records and report keep descriptor
  order with those of the other bursts.
* These records wait for no event. The held descriptors are retired behind the bursts that were
  matched or missed before, so ``desc_ready`` rises again (under the rules of the section on
  bursts and descriptors) and the rest of the burst's descriptors are taken as they are offered.
* The burst never becomes waiting. Its start or lost event is undescribed, and like any event it
  misses the waiting bursts with older keys.
* The burst is counted once in LONG_BURSTS, when its ``desc_depth``-th descriptor is taken.
  The drop happens at the descriptor port whatever CTRL.enable is.
* A reset before the burst's last descriptor ends the drop like any other held state, and the
  descriptors taken after the reset are a new burst.

For example, with the shipped queue of 32 a burst of 40 allocations gets 40 empty records and a
report with outcome missed, LONG_BURSTS and MISSED go up by one, and its ``phy_start`` adds one to
UNDESCRIBED with its words dropped (not counted as excess). The bursts after it are received as
usual. A burst of exactly ``desc_depth`` descriptors is held whole and received as usual.

Receiving a burst
~~~~~~~~~~~~~~~~~

After a matched start the receiver takes exactly the burst's length on the line, counted in
valid words from the start word, and the burst is complete. Words after that and before the next
event are excess: they are dropped and counted. So are words before the first start after a
reset. The words of an undescribed start are dropped without being counted as excess.

Any event that comes before the burst in progress is complete truncates it. With FEC, the
codeword open at that point is not decoded: its data words are passed on as received and count
as damaged, and it is not counted as a codeword. The parser works on the words that were
received, as below.

While CTRL.enable is 0, events are ignored as if they had not come. A burst in progress is still
received to its length, and later words are excess.

Parsing
-------

Normal operation
~~~~~~~~~~~~~~~~

The FS header is HEC-decoded. When it fails its HEC, or its corrected ONU-ID differs from the
burst's, the burst has a header error: every descriptor gets an empty status record, no PLOAMu
message or XGEM frame is passed on, the BIP count is 0, and the report's outcome is header fail
or ONU mismatch. Its codeword counts are still reported.

Otherwise the PLOAMu message, when present, goes to the PLOAMu port, and each allocation is
parsed. Its status record has:

* ``st_alloc_id`` and ``st_frame`` from its descriptor.
* ``st_dbru`` set when its DBRu word was received, with ``st_bufocc`` the word's bits 31:8 and
  ``st_crc_fail`` set when the CRC-8 does not match. Otherwise all three are 0.
* ``st_words`` the number of its received payload words that belong to non-idle XGEM frames,
  header words included.

An empty status record has the descriptor's Alloc-ID and frame and every other field 0.

When the trailer is received, the BIP error count is that of the whole burst.

Truncated bursts
~~~~~~~~~~~~~~~~

When the burst ends early, the allocation in progress ends with the last word received: its DBRu
fields are set if its DBRu word was received, and its word count covers the words received.
Every later allocation of the burst gets an empty status record. A PLOAMu message cut short is
dropped. The BIP count is 0, even when the cut falls after the trailer (in the parity of the last
codeword). The report's outcome is truncated unless the burst has a header error.

Delineation
~~~~~~~~~~~

Each allocation's payload is delineated on its own, from its first payload word:

* At each frame boundary, when fewer than two payload words remain, they are skipped.
* Otherwise the next two words are a header and are HEC-decoded. A header that fails its HEC
  ends delineation for the rest of the allocation: it is counted as a HEC failure and a
  delineation loss, and the remaining words are dropped.
* A corrected header whose frame (2 + ceil(PLI / 4) words) does not fit in the rest of the
  allocation also ends delineation: it is counted as a delineation loss, the frame is not passed
  on and the remaining words are dropped.
* An idle frame is consumed.
* Any other frame is passed on at the XGEM port.

The counts of received words and the XGEM port use the corrected headers. The header words of a
frame that is passed on count as received words. Those of a header that fails its HEC, of a frame
that overruns the allocation and of an idle frame do not.

When a truncated burst ends inside an allocation, the delineation stops with the last word
received. A single header word at that point is dropped without a decode and counts nowhere. A
frame whose header was received but not all its payload is passed on as far as it got and then
closed as described below, and its received words count.

XGEM port
~~~~~~~~~

A frame comes out as one beat per payload word, ``xg_sof`` on the first and ``xg_eof`` on the
last, with its header fields, Alloc-ID and ONU-ID held on every beat. ``xg_bytes`` is 4 on every
beat but the last, where it is PLI modulo 4, or 4 when that is 0. A frame with PLI 0 is one beat
with ``xg_sof`` and ``xg_eof`` set and ``xg_bytes`` 0, and no data.

``xg_err`` on the last beat is set when any word of the frame, header or payload, came from a
failed or undecoded codeword, or when the frame was cut short. A frame cut short by a truncated
burst ends with one extra beat that has ``xg_eof`` and ``xg_err`` set and ``xg_bytes`` 0. When the
cut came right after the header, that beat is the frame's only beat and also has ``xg_sof`` set.
``xg_err`` is 0 on every beat but the last, and ``xg_data`` is 0 on a beat without data.

Frames come out in line order. Beats of a frame need not be in consecutive cycles.

PLOAMu port
~~~~~~~~~~~

A PLOAMu message is 12 words. It is stored when a whole message slot of the PLOAMu FIFO
(``ploam_depth`` messages) is free as its first word is parsed and all 12 words are received;
otherwise it is dropped. Each message of a burst without a header error is counted exactly once,
when it ends, as received (stored) or dropped. The message of a burst with a header error is not
counted, and neither is a message of which no word was received. A message is offered only once all its 12 words are stored, so the port never waits for
the line. ``pl_err`` is set on every word of a message that has a word of a failed or
undecoded codeword. ``pl_onu_id`` is the burst's ONU-ID. ``pl_valid`` stays high from a message's
first word to its last.

Outputs and their order
~~~~~~~~~~~~~~~~~~~~~~~

Every descriptor taken gets exactly one status record, in descriptor order, unless a reset comes
first. Every matched, missed or dropped burst gets exactly one report, in descriptor order. A
report comes no earlier than the last status record of its burst. XGEM frames and PLOAMu messages
are in line order. There is no fixed latency on any output.

Report fields
~~~~~~~~~~~~~

================= ==========================================================================
Field             Value
================= ==========================================================================
br_onu_id         ONU-ID of the burst's first descriptor
br_frame          the burst's frame
br_start_time     the burst's StartTime
br_ind            Ind of the corrected FS header; 0 on a header failure or for lost and missed
br_outcome        0 ok, 1 header fail, 2 ONU mismatch, 3 truncated, 4 lost, 5 missed
br_bip_errors     BIP error count, 0 when the burst was truncated or has a header error
br_cw_count       codewords decoded
br_cw_corrected   decoded codewords with at least one symbol corrected
br_cw_failed      codewords that failed
br_symbols        symbols corrected in the burst
br_hec_failures   XGEM headers of the burst that failed their HEC
================= ==========================================================================

A header error (a HEC failure or an ONU mismatch) wins over truncation. Lost and missed bursts
have every count 0.

Registers
---------

The APB slave has 32-bit registers at word addresses. An access takes the usual setup and access
phases. ``pready`` is high in the access phase except as noted below, and low during reset. An
address not in the table gives ``pslverr`` and reads as 0. Writes to read-only registers are
ignored without an error.

========== ============== ==== ===============================================================
Address    Name           Type Content
========== ============== ==== ===============================================================
0x000      ID             RO   0x55535258
0x004      CTRL           RW   bit 0 enable (1 after reset); bit 1 writes 1 to clear every
                               global counter and reads 0
0x008      IDLE_PORT      RW   bits 15:0 Port-ID of idle frames (0xFFFF after reset)
0x00C      IRQ_STATUS     W1C  bits 7:0 pending interrupt causes, cleared by writing 1
0x010      IRQ_MASK       RW   bits 7:0 enabled causes (0 after reset)
0x020      ONU_SEL        RW   bits 9:0 ONU-ID; bit 16 clears the entry once read
0x024      ONU_SYMBOLS    RO   per-ONU symbols corrected
0x028      ONU_CW_FAILED  RO   per-ONU failed codewords
0x02C      ONU_BIP        RO   per-ONU BIP errors
0x030      ONU_HEC        RO   per-ONU XGEM HEC failures
0x100+4i   COUNTER[i]     RO   global counter i, 0 <= i <= 19
========== ============== ==== ===============================================================

Interrupts
~~~~~~~~~~

A cause is raised in the cycle of its event and reads 1 in IRQ_STATUS from the next cycle,
whatever the mask. The event of causes 0, 1, 2 and 4 is the report's output transfer. An
undescribed event has no output, and it raises bit 3 two cycles after its ``phy_start`` or
``phy_lost``. Causes 5 to 7 have no output transfer of their own either, and they are raised after
the burst's start word and no later than its report. ``irq`` is high while IRQ_STATUS AND IRQ_MASK
is not zero. A write that clears a cause in the cycle in which it is raised leaves it set.

=== =====================================================================
Bit Cause
=== =====================================================================
0   a report with outcome header fail or ONU mismatch
1   a report with at least one failed codeword
2   a report with outcome lost or missed
3   an undescribed event
4   a report with outcome truncated
5   an XGEM header that failed its HEC, or a delineation loss
6   a PLOAMu message dropped
7   a PLOAMu message stored
=== =====================================================================

Global counters
~~~~~~~~~~~~~~~

Every counter is ``counter_w`` bits wide (32 as shipped), saturates at 2^counter_w - 1 and is
cleared by reset and by CTRL bit 1.
A counter counts events in the cycles after its output transfer (report, record or frame beat),
so a read sees every event at least four cycles older than its access phase. UNDESCRIBED and
EXCESS_WORDS count events at the input, which pass the burst unit's matching stage first, so a
read sees every undescribed event and excess word at least five cycles older than its access
phase. LONG_BURSTS counts at the descriptor port, and a read sees every burst whose
``desc_depth``-th descriptor was taken at least five cycles before its access phase.

== ===================== ========================================================================
i  Name                  Counts
== ===================== ========================================================================
0  BURSTS                reports with outcome ok, header fail, ONU mismatch or truncated
1  LOST                  reports with outcome lost
2  MISSED                reports with outcome missed
3  TRUNCATED             reports with outcome truncated
4  UNDESCRIBED           undescribed events
5  EXCESS_WORDS          excess words
6  CODEWORDS             sum of br_cw_count
7  CW_CORRECTED          sum of br_cw_corrected
8  SYMBOLS               sum of br_symbols
9  CW_FAILED             sum of br_cw_failed
10 HEADER_ERRORS         reports with outcome header fail or ONU mismatch
11 BIP_ERRORS            sum of br_bip_errors
12 XGEM_FRAMES           frames passed on at the XGEM port, counted at their first beat
13 HEC_CORRECTED         XGEM headers (idle ones included) corrected in one or two bits
14 HEC_FAILED            XGEM headers that failed their HEC
15 DELINEATION_LOSSES    allocations whose delineation ended early
16 PLOAM_RECEIVED        PLOAMu messages stored
17 PLOAM_DROPPED         PLOAMu messages dropped
18 CRC_FAILURES          status records with st_crc_fail set
19 LONG_BURSTS           bursts of more than ``desc_depth`` descriptors, dropped
== ===================== ========================================================================

Per-ONU counters
~~~~~~~~~~~~~~~~

Each ONU-ID below ``num_onu`` has four saturating counters of ``counter_w`` bits, cleared by
reset: symbols corrected, failed codewords, BIP errors and XGEM HEC failures. Each report with
outcome ok, header fail, ONU mismatch or truncated adds its ``br_symbols``, ``br_cw_failed``,
``br_bip_errors`` and ``br_hec_failures`` to the counters of its ONU-ID. Bursts of larger ONU-IDs
are not counted per ONU.

A write to ONU_SEL starts a read of the four counters of that ONU into the window registers 0x024
to 0x030. The read is queued behind every update of a report emitted before the write's access
phase. A read of the window waits, with ``pready`` low, until the read started by the last ONU_SEL
write has finished. A write to ONU_SEL can also wait, with ``pready`` low, while the reads of
several earlier ONU_SEL writes are still queued. The window holds every update of a report emitted
before the access phase of the ONU_SEL write, and none of a report emitted after the window read
has finished; reports in between may or may not be included. With bit 16 set, the entry is cleared
as it is read, and every update lands either in the window or in the cleared entry, never in both
and never in neither. An ONU-ID of ``num_onu`` or more reads zeros and clears nothing. CTRL bit 1
does not clear the per-ONU counters.

Reset
-----

``rst_n`` resets the whole block, which has one clock domain. Its release is synchronized: the
block leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises, and the third
rising edge is the first at which a port other than the APB can take a transfer. While in reset
``desc_ready``, ``pready`` and every valid output are low, and events and words are ignored.
``pready`` is still low at the third edge, so the first APB transfer completes at the fourth edge
at the earliest.

A reset in mid-operation discards every held descriptor, every burst in flight, the PLOAMu FIFO,
every counter and the per-ONU counters. Descriptors taken before the reset get no status record.
A reset cuts an XGEM frame or a PLOAMu message in the middle of its transfer with no closing beat,
so a consumer must drop an open frame or message when ``xg_sof`` or ``pl_first`` comes again.
After reset the receiver drops words until the next start, counting them as excess, and the next
start is matched against the descriptors pushed since.

Throughput
----------

The receiver keeps up with any sequence of bursts at one word per cycle, with every codeword in
error, as long as every start has at least six cycles without a valid word between it and the
last word of the burst before, and every burst's descriptors were taken before its event. No
queue overflows and no output is lost. Note that a descriptor is held until its allocation has
been parsed, which is about one codeword's decoding time after the burst's end, so the
descriptors of the bursts still in the decoder count against ``desc_depth``. A scheduler that
keeps more than ``desc_depth`` descriptors in flight sees ``desc_ready`` low, and a burst whose
descriptors could not be pushed in time is undescribed. A burst of more than ``desc_depth``
descriptors is never received (see bursts longer than the queue). ``pl_ready`` held low
only fills the PLOAMu FIFO, after which messages are dropped and counted.

Where requests meet
-------------------

* A descriptor push and an event in the same cycle: the event is matched without the pushed
  descriptor.
* An APB read of a global counter and its event in the same cycle: the read returns the value
  before the event.
* A per-ONU update and an ONU_SEL read of the same ONU: as in the per-ONU counters section.
* CTRL bit 1 and counter events: a clear drops every event raised in its access-phase cycle or
  before and keeps every later one. An event is raised in the cycle of its output transfer, an
  undescribed event two cycles after its ``phy_start`` or ``phy_lost``, an excess word three
  cycles after the word, and a LONG_BURSTS event one cycle after its descriptor is taken. The HEC, delineation and PLOAMu counts are raised after the burst's start
  word and no later than its report.
* An IRQ_STATUS write and a cause raised in its access-phase cycle: as in the interrupts section.
* A reset in mid-burst: as in the reset section.

