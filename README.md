# Olivet-DBA

Olivet-DBA is a dynamic bandwidth allocator for one XGS-PON OLT port. It serves up to 1,024
T-CONTs on 256 ONUs and recomputes the whole upstream bandwidth map in every 125 us frame from the
allocation-status reports of the previous frame. A guaranteed pass (fixed, then assured bandwidth)
comes first, then a weighted deficit-round-robin surplus pass, and the grants are packed into one
burst per ONU as BWmap allocation records. It runs on one 311.04 MHz clock, one cycle per upstream
word, and is built for ASAP7. This is release 1.0 of the allocator; its open items are in the known
issues.

```
              APB                        quiet requests        schedule hints (co)
               |                               |                      |
         +-----v------+   +---------+    +-----v-----+          +-----v-----+
         |  olv_cfg   |   | olv_seq |    |  olv_pk   |          | olv_hint  |
         | registers, |   | frames, |    |  quiet    |          +-----+-----+
         | commands,  |   | phases  |    |  table    |                |
         | commit     |   +----+----+    +-----+-----+                |
         +-----+------+        |               |                      |
               |          +----v----------+    |     allocation       |
               |          |   olv_sweep   |    |     status           |
               |          | fixed, assured|    |        |             |
               |          | (olv_gp_*)    |    |   +----v----+        |
               |          | surplus rounds|<---+   | olv_rpt |        |
               |          | (olv_sp)      |        | intake  |        |
               |          +-------+-------+        +----+----+        |
               |                  |                     |             |
         +-----v------------------v---------------------v-------------v---+
         |  olv_mem: T-CONT SRAM (1,024 x lanes)   ONU SRAM (256 entries)   |
         +---------------------------------+----------------------------------+
                                           |
                                 +---------v---------+      +-----------+
                                 |  olv_pk packer    +----->+ olv_emit  +----> records, map_done,
                                 |  ONU and list walk|      | deadline  |      map_abort
                                 +-------------------+      +-----------+
```

## Features

- One map per frame, complete long before the frame ends, with a fixed-only fallback map when a
  map misses its deadline.
- Demand from DBRu reports, reconciled exactly against every map sent since the report's frame,
  aged out after four frames, and estimated from received words for T-CONTs that do not report.
- Fixed and assured rates with 1/256-word credit, and a surplus pass of up to four weighted DRR
  rounds, each sized from the room and weight left at its start (water filling), with maxima, a
  minimum grant, deficits carried between frames, and a round that the room cut finished first in
  the next frame.
- One burst per ONU: burst overhead, PLOAMu words and DBRu words are charged once, StartTimes are
  packed back to back, and quiet windows (also across a frame edge) are carved out at the start of
  a frame.
- Configuration through shadow tables and a command queue, made live atomically at the next frame
  boundary by a commit.
- co build: a schedule-hint port that grants announced words ahead of the report.

The specification is [doc/interface.rst](doc/interface.rst), the microarchitecture is described in
[doc/architecture.rst](doc/architecture.rst), the design review in
[doc/design_review.rst](doc/design_review.rst) and open items in
[doc/known_issues.rst](doc/known_issues.rst). The register header for software is
[sw/olv_dba_regs.h](sw/olv_dba_regs.h).

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | the allocator's section of the regression in `dv/regress.list` |
| `make test VARIANT=co SEED=7 TEST=random` | one top-level test (kinds `sr`, `co`, `sr_small`, `co_small`) |
| `make elab` | elaboration with the chip rules: no latch, loop, undriven or multiply driven net |
| `make synth` | synthesis of both builds for ASAP7 at 311.04 MHz, macros as black boxes |
| `make mutants` | the 30 planted faults of `dv/mutants/table.tsv`, each on a copy, against its test or proof |
| `make formal` | the proofs under `dv/formal/` |
| `make coverage` | line and branch coverage of `rtl/` over the regression, with the simulator that counts it |
| `make pnr` | layout of the sr build (`PNR_BUILD=co` for co) through detailed route, its checks, and the proof that the routed netlist equals the RTL |
| `make equiv` | the proof that each build's synthesized netlist equals the RTL |
| `make gate` | the sr netlist through one top-level test and a reset check from unknown state |

CI runs `make lint`, `make test`, `make elab`, `make mutants`, `make formal` and `make coverage`
through `.ci/run`, and for the upstream receiver (below) `make lint`, `make test`, `make elab`,
`make header-check` and `make mutants` with `BLOCK=usrx`. The layout, equivalence and gate-level runs are outside CI. The tools behind these targets and their versions are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Each figure was measured by the command in its row, at full size (1,024 T-CONTs, 256 ONUs,
38,880-word frames), seed 1. The tests print theirs on a `FIGURE` line and fail when the target is
missed. `make pnr`, `make equiv`, `make gate`, `make coverage` and `make mutants` fail on a miss as
well; `make synth` only reports its figures, which are read against the targets here.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Map complete after the strobe, 1,024 backlogged T-CONTs on 256 ONUs, a commit pending, intake at its densest | within 30,000 cycles | 12,358 cycles | `make test VARIANT=sr TEST=worst_case` |
| The same with maxima that keep all four surplus rounds sweeping every slot | within 30,000 cycles | 17,557 cycles | `make test VARIANT=sr TEST=worst_rounds` |
| Words granted under overload, of those not spent on overhead or quiet windows | at least 99% | 99.974% (lowest of 15 maps) | `make test VARIANT=sr TEST=overload_fill` |
| The same with weights 1 to 16 and more than half of the weight capped at low maxima, the specification's worked case among the maps | at least 99% | 99.954% (lowest of 24 maps, seeds 1 and 2) | `make test VARIANT=sr TEST=overload_mixed SEED=2` |
| The same under nested caps in four groups, outside the populations four rounds fill (see the specification) | not required | 69.868%, a known issue | `make test VARIANT=sr TEST=overload_nested` |
| Fixed plus assured words of every backlogged T-CONT | in the second frame after its report | met, 0 of 7,680 T-CONT maps short | `make test VARIANT=sr TEST=guarantee_delay` |
| Surplus of each T-CONT over 64 overloaded frames, against its max-min fair share | within one quantum | 0.97 quanta at worst | `make test VARIANT=sr TEST=fairness64` |
| The same with weights 1 to 16 and low maxima | within one quantum | 11.33 quanta, missed (known issues) | `make test VARIANT=sr TEST=fairness_mixed` |
| Fallback map from the latest legal deadline (35,000) | complete before the next strobe | done at cycle 37,059 | `make test VARIANT=sr TEST=fallback_latest` |
| Standard cells, SRAM macros excluded | under 30,000 | sr 27,336, co 29,901 | `make synth` |
| Worst setup slack at 311.04 MHz, ASAP7 slow corner, before placement | not negative | sr +116.6 ps, co -24.2 ps, missed for co (known issues) | `make synth` |
| Nets routed and router DRC violations | every net, none | sr 34,469 of 34,469 and 0, co 40,913 of 40,913 and 0 | `make pnr`, `make pnr PNR_BUILD=co` |
| Worst setup and hold slack after routing, slow corner | not negative | sr +651.3 and +50.4 ps, co +692.3 and +41.4 ps | `make pnr`, `make pnr PNR_BUILD=co` |
| Worst setup and hold slack after routing, fast corner | not negative | sr +1,399.6 and +7.1 ps, co +1,361.7 and +4.4 ps | `make pnr`, `make pnr PNR_BUILD=co` |
| Routed and synthesized netlists equal to the RTL | proved | both builds proved (with the control rule off, see the known issues) | `make pnr`, `make equiv` |
| Synthesized netlist in the simulator | one test passes, control outputs known after reset from X | single_tcont passes, 40,243 cycles without an unknown control output | `make gate` |
| Line and branch coverage of `rtl/` | 90% | 99.6% lines, 98.8% branches, 28 of 28 cover points | `make coverage` |
| Planted faults | each killed or proved equivalent | 22 killed, 8 proved equivalent, none waived | `make mutants` |

Under plain overload the first surplus round already fills the frame, so the map is done early.
The second row caps all but 24 T-CONTs just above their guarantee, so that four full surplus
sweeps run, which is the longest pass the rules allow. The layout figures are for the whole block
at 50% core utilisation (sr 231.5 um square with 33 SRAM macros, co 277.5 um square with 49), after
detailed route, with the macros' single timing view at both corners. The cell counts after layout
(sr 32,019, co 37,792) include the buffers added by timing and hold repair.

The proofs (`make formal`) are unbounded for the SRAM arbiters, the sweep FIFO, the status intake
and the command queue, and bounded for the packer (its invariants to depth 24, its walk-time bound
to depth 30), each at small sizes and each with cover checks.

## Upstream burst receiver (olv_usrx)

The upstream burst receiver is the first companion block. It takes the descrambled words of
XGS-PON upstream bursts from the PHY adaptation, matches each burst to the scheduler's
descriptors by frame and StartTime, decodes its RS(248,216) codewords, parses the FS burst and
delineates the XGEM frames of every allocation. Its allocation-status records carry exactly the
fields of the allocator's status input, so `st_*` connects straight to `olv_dba`. It builds and
tests on its own, from `rtl/usrx/olv_usrx.f`, which also lists the shared RAM wrappers and the
reset synchronizer.

```
  descriptors       PHY words, start and lost events
       |                        |
  +----v------------------------v----+
  | olv_usrx_burst: descriptor FIFO, |
  | event matching, segmentation     |
  +---+-----------------+--------+---+
      | tokens,         | words  |
      | descriptors     v        v
      |          +-----------+ +-------------+
      |          | olv_rs_syn| | olv_rs_buf  |
      |          +-----+-----+ | delay RAM,  |
      |                v       | correction  |
      |          +-----------+ +--^-------+--+
      |          | olv_rs_kes|    | head  |
      |          +-----+-----+    |       |
      |                v          |       |
      |          +----------------+-+     |
      |          | olv_rs_chien     |     |
      |          | search, Forney,  |     |
      |          | ring of stacks   |     |
      |          +------------------+     |
  +---v-----------------------------------v---+
  | olv_usrx_fs: header HEC, PLOAMu, DBRu, BIP +----> PLOAMu messages
  +---------------------+---------------------+
                        v
  +---------------------+---------------------+
  | olv_usrx_xgem: delineation (olv_bch_hec)  +----> XGEM frames, status records, burst reports
  +---------------------+---------------------+
                        v
  +---------------------+---------------------+
  | olv_usrx_ctl: APB, counters, per-ONU RAM  +----> APB, irq
  +-------------------------------------------+
```

### Features

- One word per cycle at 311.04 MHz with no backpressure on the line, for any burst sequence with
  the minimum gap and every codeword in error.
- RS(248,216) decoding of full and shortened codewords: syndromes at four bytes a cycle, a
  reformulated inversionless Berlekamp-Massey solver at two iterations a cycle (16 cycles a
  codeword), and a Chien and Forney search at eight positions a cycle with an error stack per
  codeword.
- Bursts matched to descriptors by frame and StartTime, so lost, missed, undescribed, truncated
  and over-long bursts and a reset in mid-burst never pair a burst with the wrong descriptors.
- FS header and XGEM header HEC (double-error correcting BCH with parity), PLOAMu messages behind
  a FIFO, DBRu CRC-8, BIP-32, idle frames, and one status record per descriptor, always in order.
- 19 global counters, four per-ONU counters for 256 ONUs in an SRAM, and eight interrupt causes.

The specification is [doc/usrx/interface.rst](doc/usrx/interface.rst), the microarchitecture is
described in [doc/usrx/architecture.rst](doc/usrx/architecture.rst), the design review in
[doc/usrx/design_review.rst](doc/usrx/design_review.rst) and open items in
[doc/usrx/known_issues.rst](doc/usrx/known_issues.rst). The register header is
[sw/olv_usrx_regs.h](sw/olv_usrx_regs.h).

### Using it

Every target takes `BLOCK=usrx`.

| Command | What it does |
|---|---|
| `make lint BLOCK=usrx` | Verilator `-Wall` and slang on the block |
| `make test BLOCK=usrx` | the receiver's section of `dv/regress.list`: unit tests, the model's self-test and the top-level tests |
| `make test BLOCK=usrx VARIANT=usrx TEST=review_u1 SEED=1` | one top-level test |
| `make elab BLOCK=usrx` | elaboration with the chip rules |
| `make synth BLOCK=usrx` | synthesis for ASAP7 at 311.04 MHz, macros as black boxes |
| `make pnr BLOCK=usrx` | layout of the whole receiver through detailed route, its checks, and the proof that the routed netlist equals the RTL |
| `make equiv BLOCK=usrx` | the proof that the synthesized netlist equals the RTL |
| `make gate BLOCK=usrx` | the synthesized netlist through one top-level test (`clean_fec`) and a reset check from unknown state |
| `make header-check` | compiles the register header and checks its definitions |
| `make mutants BLOCK=usrx` | the planted faults of `dv/usrx/mutants/table.tsv` |

Coverage and proofs in CI are not set up for this block yet (`make coverage` and `make formal`
refuse `BLOCK=usrx`).
The proofs written so far run with `dv/formal/run.sh --root dv/usrx/formal` (with
`FORMAL_TIMEOUT=300` for the five-minute limit they were written to) and are listed in the known
issues.

### Measured results

Each figure was measured by the command in its row at the shipped sizes, seed 1. The top-level
tests print theirs on `FIGURE` lines and fail when a word is lost, a queue overflows or a count
differs from the model. The budgets are those of the receiver's plan. No area target was set for
this block; synthesis reports its cell count.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Line rate with every codeword in error, a burst of 10,602 words of full codewords (16 symbol errors each) | no word lost, no queue overflow | 10,602 words in 10,613 cycles, no loss, 171 corrected codewords as the model | `make test BLOCK=usrx VARIANT=usrx TEST=review_u1` |
| A full codeword, a 9-word last codeword, then minimum bursts with 6-cycle gaps, every codeword in error | no word lost, no queue overflow | no loss, 20 corrected and 6 failed codewords as the model | `make test BLOCK=usrx VARIANT=usrx TEST=review_u4` |
| Solver time per codeword | 16 cycles or fewer | 16 cycles, every gap between back-to-back codewords | `make test BLOCK=usrx VARIANT=unit:dv/usrx/unit/kes/tb.f TEST=throughput ARGS=+TEST=throughput` |
| Search time per codeword of L words | ceil(L / 2) cycles | 31 cycles for 62 words, 5 for 9 words | `make test BLOCK=usrx VARIANT=unit:dv/usrx/unit/chien/tb.f TEST=throughput ARGS=+TEST=throughput` |
| Delay buffer high-water mark | within its 512 words | 104 words | `make test BLOCK=usrx VARIANT=usrx TEST=review_u1` |
| Delay buffer codeword records, one-word cuts every 7 cycles behind parser stalls | within the architecture's bound of 43 | 17 records | `make test BLOCK=usrx VARIANT=usrx TEST=review_record_bound` |
| Decoding latency, start word to the burst's first XGEM beat | none set | 131 cycles (70 from the end of the first codeword) | `make test BLOCK=usrx VARIANT=usrx TEST=latency` |
| Standard cells, RAM macros excluded | reported | 94,052 (three macros) | `make synth BLOCK=usrx` |
| Worst setup slack at 311.04 MHz, ASAP7 slow corner, before placement | not negative | +126.3 ps | `make synth BLOCK=usrx` |
| Nets routed and router DRC violations | every net, none | 104,473 of 104,473 and 0 | `make pnr BLOCK=usrx` |
| Worst setup and hold slack after routing, slow corner | not negative | +1,139.5 and +47.8 ps | `make pnr BLOCK=usrx` |
| Worst setup and hold slack after routing, fast corner | not negative | +1,590.0 and +13.5 ps | `make pnr BLOCK=usrx` |
| Routed and synthesized netlists equal to the RTL | proved | not proved: the checker gives no answer since the codeword-record FIFO took its depth of 43 (both were proved before that change, with the control rule off as for the allocator) | `make pnr BLOCK=usrx`, `make equiv BLOCK=usrx` |
| Synthesized netlist in the simulator | one test passes, control outputs known after reset from X | clean_fec passes (4,887 checks), every control output known in the 8 cycles of reset and the 568 after | `make gate BLOCK=usrx` |
| Planted faults | each killed or proved equivalent, at most two waived | 29 rows (one of the 30 drawn did not build): 20 killed, 7 proved equivalent, 2 waived | `make mutants BLOCK=usrx` |

The layout figures are for the whole receiver at the shipped sizes, 191.0 um square at 45% core
utilisation with its three macros, after detailed route, with the macros' single timing view at
both corners. The cell count after layout (103,745) includes the buffers added by timing and hold
repair. The register files' pins sit on every third M4 track beside the macros' own supply rails,
so the layout moves each macro by a few nanometres after placement to keep the M5 tracks off its
pins (`syn/usrx/macro_snap.tcl`). Without that the router was left with 45 to 50 violations at
those pins.
