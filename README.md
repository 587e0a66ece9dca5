# Olivet-DBA

Olivet-DBA is a dynamic bandwidth allocator for one XGS-PON OLT port. It serves up to 1,024
T-CONTs on 256 ONUs and recomputes the whole upstream bandwidth map in every 125 us frame from the
allocation-status reports of the previous frame. A guaranteed pass (fixed, then assured bandwidth)
comes first, then a weighted deficit-round-robin surplus pass, and the grants are packed into one
burst per ONU as BWmap allocation records. It runs on one 311.04 MHz clock, one cycle per upstream
word, and is built for ASAP7. This is release 1.1 of the allocator; its open items are in the known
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
  rounds (water filling) with quanta and deficits in 1/256 of a word. The first round steps from
  the level that the last pass reached, which the assured sweep evaluates for every T-CONT, so a
  steady overloaded population fills the frame in one round however its maxima are nested. The
  minimum grant is tested on each T-CONT's record in the map. A T-CONT below it is held in its
  deficit across frames and takes a whole record once its allowance reaches half of it, keeping
  the rest as a debt, and the last round lets every T-CONT still held take its record, so shares
  below the minimum grant fill the frame too. A round that the room stops is cut to what fits and
  finished first in the next frame, and while only a new burst could take the rest of a map,
  every grant leaves room for a T-CONT that can.
- One burst per ONU: burst overhead, PLOAMu words and DBRu words are charged once, StartTimes are
  packed back to back, and quiet windows (also across a frame edge) are carved out at the start of
  a frame.
- Configuration through shadow tables and a command queue, made live atomically at the next frame
  boundary by a commit.
- co build: a schedule-hint port that grants announced words ahead of the report.

The block is specified in the [interface specification](doc/interface.rst) and described in the
[microarchitecture](doc/architecture.rst). The [design review](doc/design_review.rst) keeps the
cases that shaped it, and the [known issues](doc/known_issues.rst) its open items. The register
header for software is [sw/olv_dba_regs.h](sw/olv_dba_regs.h).

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | the allocator's section of the regression in `dv/regress.list` |
| `make test VARIANT=co SEED=7 TEST=random` | one top-level test (kinds `sr`, `co`, `sr_small`, `co_small`) |
| `make elab` | elaboration with the chip rules: no latch, loop, undriven or multiply driven net |
| `make synth` | synthesis of both builds for ASAP7 at 311.04 MHz, macros as black boxes |
| `make mutants` | the 50 planted faults of `dv/mutants/table.tsv`, each on a copy, against its test or proof |
| `make formal` | the proofs under `dv/formal/` |
| `make coverage` | line and branch coverage of `rtl/` over the regression, with the simulator that counts it |
| `make pnr` | layout of the sr build (`PNR_BUILD=co` for co) through detailed route, its checks, and the proof that the routed netlist equals the RTL |
| `make equiv` | the proof that each build's synthesized netlist equals the RTL |
| `make gate` | the sr netlist through one top-level test and a reset check from unknown state |

CI runs `make lint`, `make test`, `make elab`, `make mutants`, `make formal` and `make coverage`
through `.ci/run`, for the allocator and, with `BLOCK=usrx` and `make header-check`, for the
upstream receiver (below), the two blocks side by side. The layout, equivalence and gate-level
runs are outside CI. The tools behind these targets and their versions are listed under
[tools/](tools/README.rst).

## Measured results

Each figure was measured by the command in its row, at full size (1,024 T-CONTs, 256 ONUs,
38,880-word frames), seed 1. The tests print theirs on a `FIGURE` line and fail when the target is
missed. `make pnr`, `make equiv`, `make gate`, `make coverage` and `make mutants` fail on a miss as
well; `make synth` only reports its figures, which are read against the targets here.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Map complete after the strobe, 1,024 backlogged T-CONTs on 256 ONUs, a commit pending, intake at its densest | within 30,000 cycles | 14,239 cycles (highest of 6 maps) | `make test VARIANT=sr TEST=worst_case` |
| The same with 2N status records in every frame, and 3N hints in co, placed at the strobe, from cycle 8,000 or spread | within 30,000 cycles | sr 15,858 cycles, co 18,349 cycles (highest of 16 maps) | `make test VARIANT=sr TEST=traffic_worst`, `make test VARIANT=co TEST=traffic_worst` |
| The longest pass the rules allow, a finishing round and four fresh rounds | within 30,000 cycles | 18,122 cycles (highest of 48 maps), 9 such passes, the one from slot 4 in 16,127 cycles | `make test VARIANT=sr TEST=worst_rounds` |
| Words granted under overload, of those not spent on overhead or quiet windows | at least 99% | 100.000% (lowest of 15 maps), first maps after 7 changes 100.000% | `make test VARIANT=sr TEST=overload_fill` |
| The same with weights 1 to 16 and more than half of the weight capped at low maxima, the specification's worked example among the maps | at least 99% | 100.000% with both seeds (lowest of 24 maps), first maps 100.000% | `make test VARIANT=sr TEST=overload_mixed`, `make test VARIANT=sr TEST=overload_mixed SEED=2` |
| The same under maxima nested in four groups | at least 99% | 100.000% (lowest of 15 maps), first map 100.000% | `make test VARIANT=sr TEST=overload_nested` |
| The same with weight 1, maxima of 4 to 256 words nested in six groups and 16 unlimited | at least 99% | 97.509% in the first map after reset, missed (known issues); 100.000% in the 64 maps after it and in the 16 maps after a commit that changes a quarter of the T-CONTs | `make test VARIANT=sr TEST=surplus_level` |
| The same with maxima nested in five groups and every T-CONT polled from the first map | at least 99% | 88.944% in the first overloaded map, missed (known issues), the only one of 16 maps below 99% | `make test VARIANT=sr TEST=surplus_nested_first` |
| The same with T-CONTs held below the minimum grant in their first map, weights 1 and 1 to 16 | at least 99% | 100.000% with both (first map and 24 maps after it) | `make test VARIANT=sr TEST=surplus_record`, `make test VARIANT=sr TEST=surplus_record SEED=2 ARGS=+weights=16` |
| The same with 64 ONUs whose T-CONTs all stay below the minimum grant | at least 99% | 100.000% (first map and 32 maps after it) | `make test VARIANT=sr TEST=surplus_bursts` |
| The same with a minimum grant of 64 above the fair level of about 32 words, 1,024 T-CONTs of weight 1 | at least 99% | 99.826% (lowest of 120 maps), first map 100.000%; with the strobe 500 to 2,000 cycles after `map_done` (seeds 2 and 3), 99.925% | `make test VARIANT=sr TEST=surplus_held_level`, `make test VARIANT=sr TEST=surplus_held_level SEED=2 ARGS=+short` |
| The same with G = 600 and shares of about 111 words a frame (255 T-CONTs of weight 8 capped at 600, one unlimited) | at least 99% | 99.367% (lowest of 31 maps), first map 100.000%, both builds | `make test VARIANT=sr TEST=surplus_held_first`, `make test VARIANT=co TEST=surplus_held_first` |
| The same with overheads of 257 to 340 words, G = 64, 110 T-CONTs capped at 70, four unlimited and four probed monitors | at least 99% | 99.214% at worst (seed 9), 99.565% and 99.729% with seeds 2 and 14 (24 maps each, both builds) | `make test VARIANT=sr TEST=surplus_share_bound SEED=9`, seeds 2 and 9 and the co lines likewise |
| The same with 104 T-CONTs on ONUs of their own with overhead 359, 100 of them capped at 25 or 35 words and 4 unlimited behind them | at least 99% | 100.000% (lowest of 24 maps, first map included), also with the strobe 500 to 2,000 cycles after `map_done`, and over 64 maps (both builds) | `make test VARIANT=sr TEST=surplus_extras_room`, `make test VARIANT=sr TEST=surplus_extras_room SEED=2 ARGS=+short`, `make test VARIANT=sr TEST=surplus_absorb_open ARGS=+maps=64` |
| The same with the capped T-CONTs on ONUs of random profiles (overheads 219 to 340, and drawn from 120 to 359 with G of 16 to 64 and maxima of 25 to 70), polled when passed by | at least 99% | 99.748% at worst (drawn, seed 23, both builds), 99.855% with seed 20 (both builds), 100.000% with seed 41, 99.852% and 99.848% drawn with seeds 11 and 35 | `make test VARIANT=sr TEST=surplus_absorb_polled SEED=23 ARGS=+draw`, the other `surplus_absorb_polled` lines |
| The same with the four late T-CONTs capped at 387 words, one below the reserve | no room idle that one of them could take | none of 17 overloaded maps, 100.000% (both builds) | `make test VARIANT=sr TEST=surplus_absorb_none` |
| The reserve kept for an absorber, populations at its edges (absorbers late or early in the ring, sharing an ONU, behind a probe), every map compared with the model | at least 99% where the fill bound applies | 99.389% at worst (late, overheads 200 to 359, G = 32), 99.757% behind a probe, 99.841% to 100.000% in the others, 100.000% with G = 600 and the absorber held below it | `make test VARIANT=sr TEST=surplus_reserve SEED=2 ARGS="+population=late +variant=1"`, the other `surplus_reserve` lines of `dv/regress.list` |
| The same with weight 1, random Alloc-IDs, one T-CONT in five with a small fixed or assured rate | at least 99% | 100.000% with both seeds (first map and 39 maps after it) | `make test VARIANT=sr TEST=overload_steady SEED=5`, `make test VARIANT=sr TEST=overload_steady SEED=7` |
| The same under random commits of weights, maxima and quiet windows | at least 99% | 100.000% (lowest of 48 maps), first maps after 48 changes 100.000% | `make test VARIANT=sr TEST=overload_churn` |
| Idle words after a round ends in a cut, and fill, maxima nested in six groups under quiet windows | less than the minimum grant plus one burst's extras; at least 99% | 0 words after each of 17 cuts (9 at slot 1,023), 0 in any of 48 maps; 100.000% (lowest of 48 maps from the second), first map after reset 97.509% (listed in the known issues) | `make test VARIANT=sr TEST=surplus_cut` |
| A slot whose record cannot fit (Alloc-ID 3, on a burst of 360 extra words) ahead of one that can (Alloc-ID 100, 50 new words a frame on an open burst) | no map leaves the minimum grant or more idle while a later T-CONT is owed words | none of 24 maps, at most 376 words idle; Alloc-ID 100 took its 50 words in 9 maps and 1,100 words in all, because a poll of Alloc-ID 3 opens its burst of 361 words and leaves 15 in the maps where it is made | `make test VARIANT=sr TEST=surplus_unfit` |
| The same with a minimum grant of 55,917 words that no record of the unlimited Alloc-ID 3 can reach, ahead of 50 T-CONTs of maximum 50 | every T-CONT owed its maximum takes it | 0 of 1,200 T-CONT maps short, no map empty | `make test VARIANT=sr TEST=surplus_unfit_large` |
| Fixed plus assured words of every backlogged T-CONT | in the second frame after its report | met, 0 of 7,680 T-CONT maps short | `make test VARIANT=sr TEST=guarantee_delay` |
| Surplus of each T-CONT over 64 overloaded frames, against its max-min fair share | within one quantum | 0.09 quanta at worst | `make test VARIANT=sr TEST=fairness64` |
| The same with weights 1 to 16 and low maxima | within one quantum | 0.83 quanta (0.59 at small size) | `make test VARIANT=sr TEST=fairness_mixed`, `make test VARIANT=sr_small TEST=fairness_mixed` |
| The same with weight 1, maxima of 4 to 256 words nested in six groups and 16 unlimited | within one quantum | 0.00 quanta | `make test VARIANT=sr TEST=surplus_level` |
| The same with one T-CONT whose share lies just below its maximum (weight 4, maximum 17, about 15.4 words a frame) among 1,023 of weight 7 | within one quantum | 0.08 quanta (Alloc-ID 500: 988 surplus words against a share of 986.7) | `make test VARIANT=sr TEST=fairness_near_grant` |
| The same with weights 1 to 16 and 40% of the maxima between 4 and 40 words | within one quantum | 0.79 to 1.00 quanta with seeds 2, 4 and 5; 1.00 with seed 3 (Alloc-ID 405, whose share is below the minimum grant, 16.0 words from it), missed (known issues) | `make test VARIANT=sr TEST=fairness_near_grant SEED=2 ARGS=+mixed`, seeds 3 to 5 likewise |
| The same with small fixed and assured rates, overheads of 20 to 60 words and the strobe 300 to 1,500 cycles after `map_done` | within one quantum | 0.79 to 0.84 quanta with seeds 1, 2, 4 and 5 (both builds); 1.05 with seed 3 (Alloc-ID 809, whose share is below the minimum grant, 16.7 words from it), missed (known issues); the coverage run's simulator draws another population from seed 5, which ends at 1.02 quanta, missed (known issues) | `make test VARIANT=sr TEST=fairness_rates_mixed SEED=3`, seeds 1, 2, 4 and 5 and the co lines likewise |
| The same with one T-CONT in eight of weight 5 capped at 17 words, whose share is its maximum | within one quantum | 0.25 quanta at worst for those T-CONTs (1,084 surplus words against 1,088), 0.99 quanta for any T-CONT (seeds 1 to 4 and 8, both builds) | `make test VARIANT=sr TEST=fairness_at_maximum`, the other `fairness_at_maximum` lines |
| The same over the 64 maps after a commit that lowers a capped T-CONT's weight from 255 to 1 (maximum 2,000), among 1,023 of weights 1 to 16, seven in eight of them capped at 1 to 20 words | within one quantum | 0.04 quanta (Alloc-ID 1023: 1,191 surplus words against a share of 1,191.7) | `make test VARIANT=sr TEST=fairness_weight_commit` |
| The same with low-weight T-CONTs held below the minimum grant under a long poll interval | within one quantum | 0.87 quanta; reports never older than 3 frames | `make test VARIANT=sr TEST=surplus_aging` |
| Fallback map from the latest legal deadline (35,000) | complete before the next strobe | done at cycle 37,059 | `make test VARIANT=sr TEST=fallback_latest` |
| The same with 2N status records after the deadline, and in co the 1,807 hints that still fit | complete before the next strobe | done at cycle 37,059 in both builds, 3 of 3 maps | `make test VARIANT=sr TEST=traffic_fallback`, `make test VARIANT=co TEST=traffic_fallback` |
| The same with `rec_ready` low until 10 cycles after the deadline and 2N status records one a cycle from it, and in co up to 3N hints beside them, deadlines 35,000, 34,000, 32,000 and 30,000 | complete before the next strobe | done 2,059 cycles after the deadline in every case, so cycle 37,059 from 35,000, 1,821 cycles before the strobe (with 1,818 hints in co) | `make test VARIANT=sr TEST=fallback_intake`, `make test VARIANT=co TEST=fallback_intake SEED=2 ARGS=+hints`, the other `fallback_intake` lines |
| QUIET_REJECT under refused port requests every cycle beside malformed QUIET_REQ writes back to back, 1.5 rejections a cycle | every rejection counted | all 847 (sr) and all 778 (co) in 6 bursts, also with accepted requests among them and a clearing write in a cycle with two rejections | `make test VARIANT=sr TEST=quiet_reject_flood`, `make test VARIANT=co TEST=quiet_reject_flood SEED=2` |
| Standard cells, SRAM macros excluded | under 30,000 | sr 28,156, co 29,677 | `make synth` |
| Worst setup slack at 311.04 MHz, ASAP7 slow corner, before placement | not negative | sr +37.0 ps, co +91.8 ps | `make synth` |
| Nets routed and router DRC violations | every net, none | sr 36,965 of 36,965 and 0, co 40,842 of 40,842 and 0 | `make pnr`, `make pnr PNR_BUILD=co` |
| Worst setup and hold slack after routing, slow corner | not negative | sr +748.0 and +52.5 ps, co +869.2 and +60.8 ps | `make pnr`, `make pnr PNR_BUILD=co` |
| Worst setup and hold slack after routing, fast corner | not negative | sr +1,454.8 and +8.8 ps, co +1,447.8 and +10.9 ps | `make pnr`, `make pnr PNR_BUILD=co` |
| Routed and synthesized netlists equal to the RTL | proved | both builds proved (without the check of clock and reset pulses, see the known issues) | `make pnr`, `make pnr PNR_BUILD=co`, `make equiv` |
| Synthesized netlist in the simulator | one test passes, control outputs known after reset from X | single_tcont passes (12 maps as the model), 40,243 cycles without an unknown control output | `make gate` |
| Line and branch coverage of `rtl/` | 90% | 99.7% lines, 99.1% branches, 28 of 28 cover points | `make coverage` |
| Planted faults | each killed or proved equivalent | 50 rows: 41 killed, 8 proved equivalent, 1 waived (M64, a faulty copy that lint refuses, see the known issues) | `make mutants` |

The first row runs a commit sweep and every surplus round that the population needs. The third
uses weight 1, no guarantee and a minimum grant of 110 words, about four times the surplus of one
T-CONT, so that T-CONTs are held for several rounds and some passes run a finishing round and then
four fresh rounds. That is the longest pass, because the finishing round does not count among the
four. A fill figure is taken over the overloaded maps, in which the T-CONTs ask for more data
words than the map leaves. The first overloaded map after the reset, after each commit and after
each new quiet prefix counts as well, and the rows give its lowest figure where the test reports
it. A fairness figure compares each T-CONT's surplus over the maps with the sum of its max-min
fair shares of their room, in quanta of the larger of its weight times the largest round quantum
and the minimum grant.

The layout figures (`make pnr`, `make pnr PNR_BUILD=co`) are for the whole block at 50% core
utilisation (sr 238.0 um square with 33 SRAM macros, co 282.7 um square with 49), after detailed
route, with the macros' single timing view at both corners. The cell counts after layout (sr
34,040, co 37,246) include the buffers added by timing and hold repair. The co build's count after
synthesis (`make synth`) lies 323 cells under the limit, and synthesis moves it by a few hundred
cells with small changes elsewhere in the RTL. The allocator is synthesized at high effort and
aims 7% inside the clock period (see [tools/](tools/README.rst)).

The proofs (`make formal`) are unbounded for the SRAM arbiters, the sweep FIFO, the status intake
and the command queue, and bounded for the packer (its invariants to depth 24, its walk-time bound
to depth 30), each at small sizes and each with cover checks.

## Upstream burst receiver (olv_usrx)

The upstream burst receiver is the first companion block, here in its release 1.0. It takes the descrambled words of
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

The FS parser keeps its header decoder and word FIFO, its BIP and codeword counts and its PLOAMu
FIFO in parts of their own (`olv_usrx_fs_header`, `olv_usrx_fs_bip`, `olv_usrx_fs_ploam`), and the
burst unit and the delay buffer build their rings from one FIFO, `olv_usrx_fifo`.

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
- 20 global counters, four per-ONU counters for 256 ONUs in an SRAM, and eight interrupt causes.

The receiver is specified in its [interface specification](doc/usrx/interface.rst) and described
in its [microarchitecture](doc/usrx/architecture.rst). Its [design review](doc/usrx/design_review.rst)
keeps the cases that shaped it, and its [known issues](doc/usrx/known_issues.rst) its open items.
The register header is [sw/olv_usrx_regs.h](sw/olv_usrx_regs.h).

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
| `make coverage BLOCK=usrx` | line and branch coverage of the receiver's RTL over its regression, and its covergroups against the receiver's [test plan](doc/usrx/test_plan.rst) |
| `make formal BLOCK=usrx` | the proofs under `dv/usrx/formal/` |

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
| A burst of more allocations than the descriptor queue holds (40 against 32), then ordinary bursts | later bursts received and reported, every descriptor one status record | passes as the model: the long burst dropped with 40 empty records and a missed report, the six bursts after it received | `make test BLOCK=usrx VARIANT=usrx TEST=long_burst SEED=1` |
| Decoding latency, start word to the burst's first XGEM beat | none set | 131 cycles (70 from the end of the first codeword) | `make test BLOCK=usrx VARIANT=usrx TEST=latency` |
| Standard cells, RAM macros excluded | reported | 94,593 (three macros) | `make synth BLOCK=usrx` |
| Worst setup slack at 311.04 MHz, ASAP7 slow corner, before placement | not negative | +408.3 ps | `make synth BLOCK=usrx` |
| Nets routed and router DRC violations | every net, none | 105,219 of 105,219 and 0 | `make pnr BLOCK=usrx` |
| Worst setup and hold slack after routing, slow corner | not negative | +1,224.5 and +57.0 ps | `make pnr BLOCK=usrx` |
| Worst setup and hold slack after routing, fast corner | not negative | +1,605.6 and +12.1 ps | `make pnr BLOCK=usrx` |
| Routed and synthesized netlists equal to the RTL | proved | both proved (88 s and 76 s), without the check of clock and reset pulses as for the allocator | `make pnr BLOCK=usrx`, `make equiv BLOCK=usrx` |
| Synthesized netlist in the simulator | one test passes, control outputs known after reset from X | clean_fec passes (4,890 checks), every control output known in the 8 cycles of reset and the 568 after | `make gate BLOCK=usrx` |
| Line and branch coverage of the receiver's RTL | 90% | 100.0% lines, 100.0% branches (after the exclusions listed in `dv/usrx/coverage/exclusions`), 103 of 103 covergroup bins | `make coverage BLOCK=usrx` |
| Planted faults | each killed or proved equivalent, at most two waived | 33 rows: 24 killed, 7 proved equivalent, 2 waived | `make mutants BLOCK=usrx` |

The layout figures (`make pnr BLOCK=usrx`) are for the whole receiver at the shipped sizes, 191.6
um square at 45% core utilisation with its three macros, after detailed route, with the macros'
single timing view at both corners. The cell count after layout (104,487) includes the buffers
added by timing and hold repair. The register files' pins sit on every third M4 track beside the
macros' own supply rails, so the layout moves each macro by a few nanometres after placement to
keep the M5 tracks off its pins (`syn/usrx/macro_snap.tcl`). Without that the router was left
with 45 to 50 violations at those pins. With the record FIFO at 64 entries the default
detailed-route seed still left 12 at one register file's pins, and seed 2 (set in
`syn/usrx/config.mk`) routes clean.
