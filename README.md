# Himalaya-SD

Himalaya-SD is a soft-output MIMO sphere detector for a 5G NR handset modem.
It takes four receive antennas and one to four layers, QPSK to 256-QAM, and
produces an 8-bit max-log LLR for every coded bit. It is sized for one full
carrier, 91.728 million REs per second on one 384 MHz clock (ASAP7). Sixteen
depth-first search engines share the work, and a node budget with a
finish-by time bounds the work of every RE, so rate and latency never depend
on the channel.

```
                 APB                                                     irq
                  |                                                       ^
          +-------v--------+   descriptors, tags, counters, errors        |
          |  alloc control |----------------------------------------------+
          +-------+--------+
                  |
   s_axis    +----v---+  H columns   +------+  W, R, order  +----------+
   --------->| ingest |------------->|  QR  |-------------->| rotation |
             +----+---+              +--+---+               +----+-----+
                  |  y, noise variance  | R                 ^    | yh, first descent, scale
                  +---------------------|-------------------+    v
                                   +----v----+   R     +-----------------+
                                   | R store |-------->|   dispatcher    |
                                   +---------+         |  + budget pool  |
                                                       +--------+--------+
                                                                | load bus, cap broadcast
                                                       +--------v--------+
                                                       | 16 engines x 4  |
                                                       | contexts, each  |
                                                       | with leaf proc. |
                                                       +--------+--------+
                                                                | completions
   m_axis_llr +--------+   +-----------+   +----------+   +------v------+
   <----------| egress |<--|  reorder  |<--| LLR unit |<--|   arbiter   |<-- erasures
   m_axis_stat|        |   | 512 slots |   +----------+   +-------------+
   <----------+--------+   +-----------+
```

## Features

- AXI4-Stream input of channel columns and received vectors with per-RE noise
  variance, group sizes 4, 6 and 12, allocation numbers on the first beat.
- APB4 registers, a 16-deep descriptor queue with push checks, status,
  counters, sticky errors and a level interrupt; C header in `sw/hsd_regs.h`.
- Fixed-point QR of each group on the Gram matrix with exact integer square
  roots and reciprocals, zero-diagonal detection, and natural, sorted-QR or
  minimum-residual layer order. The minimum-residual order scores all L!
  orders on the group's pilot over a shared prefix tree of Cholesky rows.
  One 4-layer group every 16 cycles in every mode.
- Rotation with the first descent to the Babai point, the LLR scale and the
  fixed clip radius, one RE every 2 cycles.
- Sixteen engines of four contexts, each a four-stage node pipeline running
  depth-first Schnorr-Euchner search with single tree search and
  counter-symbol leaf updates, the tightened pruning test, a per-turn
  selection that skips whole constellation columns and rows at no cost in
  turns, and adaptive radius scaling with one, L or 2L spheres under either
  schedule of the first reference document.
- Budget pool with P + B <= POOL_MAX, finish-by times with cap broadcast,
  output-paced admission, and a 512-slot reorder buffer. REs taken during an
  output stall are stamped two counts apart, and a budgeted RE waits at
  ingest while an unlimited allocation is still in the block, so every
  budgeted RE keeps its latency bound. An RE that has spent
  its own average budget goes on in its tail, where only nodes that can still
  improve its ML point pass, so the pool's top-ups go to REs whose hard
  decision can still change (status bit TAIL, counter TAIL_COUNT).
- Finished REs reach the LLR unit oldest first, by sequence number, from an
  all-against-all arbiter over the sixteen engines and the erasure path.
- LLR formation with rounding, one-step minimum and clip level, layer
  de-permutation and NR bit order, dense packing with a partial-beat flush,
  and an optional per-RE status stream.

The interface is specified in `doc/interface.rst`, the arithmetic in
`doc/algorithm.rst`, the units in `doc/architecture.rst`, the review of the
plan in `doc/design_review.rst` and the verification in
`doc/verification.rst` and `doc/test_plan.rst`. `doc/soft_input_study.rst`
is a model study for soft input, which the block does not have.

## Release

This is release 1.0. Every feature of the specification is in, no known
issue is data corruption or a hang, and every check of the requirements ran:
lint, elaboration, the tests, formal proofs, coverage, mutants, the measured
figures, synthesis of the full block, layout unit by unit with the proofs of
the routed netlists, and the gate-level tests. Since the release was first
named, finished REs reach the LLR unit oldest first and the latency target
holds in every test. The runs that were not repeated on the final RTL are
named under Measured results and Layout. The known issues below remain.

## Use

The test command is

```
make lint elab test
```

and CI (`.ci/run`) runs it with `make formal`, `make mutants` and
`make coverage`, lint and the proofs beside the other steps. Its run times
are in `doc/verification.rst`.

`make lint` runs Verilator and slang on both builds of the RTL and checks
that every RTL file is in Verible's format. `make test` runs the reference
model's self-tests, every unit testbench, the top-level tests with the soak
test on three fixed seeds (`make soak-seeds`) and the reset test from
unknown values (`make rtl-reset_x`) on the simulator and fails on any
failure not listed in `dv/known_failures.txt`. Other targets: `make
measure` (the requirements' figures, reduced sizes, or `HSD_FULL=1` for the
full sizes), `make formal`, `make coverage`, `make mutants`, `make synth`,
`make synth-unit UNIT=name`, `make unit-NAME`, `make top-NAME`, `make pnr`
and `make gate` (both below). Every synthesis run builds for 95% of the
period and reports its slack against the full 2.604 ns, so a unit that meets
keeps about 130 ps for the wires of its layout. The tools behind each step
and their versions are listed in `tools/README.rst`.

## Layout

`make pnr` runs outside CI. For each unit it synthesizes the RTL with the
layout constraints of `pnr/constraints.sdc`, lays it out with the router
under the stock OpenROAD-flow-scripts on ASAP7 with the settings of
`pnr/config.mk`, and proves the routed netlist equal to the unit's RTL. Then
`pnr/report.py` writes `build/pnr/table.md` and fails on a missed figure or
on a report it cannot read. `PNR_JOBS` units run at once (2 by default), and
a unit is laid out again only when one of its own RTL files
(`pnr/rtl_files.py` lists them) or a layout input is newer than its last
run. `make pnr-NAME` runs one unit. The flow stops at the final report and
the routed netlist, so no GDS is merged.

The block is about 3.5 million cells, so it is laid out unit by unit at
full size, and the block as a whole is not laid out.

- Every unit of `rtl/hsd.f` but QR is laid out whole. The engine is laid out
  once for its sixteen copies, with its 40 register-file macros.
- QR is laid out as its four Cholesky rows, its order tree and its
  selection, each with the parameters it has inside QR, and these six parts
  stand for QR in the table. QR was also laid out whole, by `make
  pnr-hsd_qr` on the final RTL: 817,251 cells with 25 macros, 117,181 um2 at
  47.8%, WC setup +230.2 ps and hold +55.7 ps, BC setup +1,376.9 ps and hold
  +12.5 ps, no DRC violation and every net routed, and its routed netlist
  was proved equal to the RTL under the key of `make pnr` in 1,508 s (peak
  about 16 GB in the equivalence checker).
- The memories map to the platform's fake macros and are placed with a 5 um
  halo.
- Both corners, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), are timed
  at 2.604 ns. The unit's neighbours take a fifth of the period on every
  port for the late check. For the early check an input changes no sooner
  than a fiftieth of the period after the edge, and an output must hold for
  a hundredth.
- Recovery and removal are cut until placement has buffered the reset, and
  a hook on the clock tree step times them from there on.
- The routed netlist of each unit is proved equal to its RTL with the
  registers free and the macros compared at their pins. Slot numbers past
  QR's last context, which arrive at the ports of QR's parts when these are
  laid out alone, read defined values in the RTL, because a read past the
  end of an array is unknown in the RTL and no netlist can equal every
  value of it.

The table is `pnr/report.py`'s. The rows of the engine, the LLR unit,
ingest, the dispatcher and allocation control are from `make pnr-NAME
PNR_CORES=2` on the final RTL, with up to three units at once beside other
work on 8 cores. The other rows are from an earlier `make pnr PNR_JOBS=3
PNR_CORES=3` on RTL whose files are the same but for the package, whose
changed constants and function (the age width and compare of the completion
order, the finish-by margin) these units do not use. Cells leave out taps
and fillers and count the macros, slack is the worst of every path group at
2.604 ns, and times are wall seconds.

| unit | cells | macros | area um2 | utilization | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | unrouted | equivalent | synthesis / layout / proof s | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hsd_qr_tree | 274,714 | 0 | 36,777 | 49.5% | +228.2 | +60.2 | +1226.4 | +22.0 | 0 | 0 | yes | 83 / 1135 / 506 | met |
| hsd_qr_select | 271,246 | 25 | 41,330 | 51.6% | +127.5 | +24.6 | +1189.5 | +27.0 | 0 | 0 | yes | 77 / 1384 / 781 | met |
| hsd_engine | 200,295 | 40 | 35,056 | 50.3% | +201.8 | +55.5 | +1225.7 | +13.8 | 0 | 0 | yes | 67 / 1839 / 213 | met |
| hsd_rotate | 123,213 | 0 | 16,974 | 50.3% | +244.4 | +62.6 | +1258.6 | +21.5 | 0 | 0 | yes | 17 / 274 / 84 | met |
| hsd_qr_row.1 | 81,821 | 0 | 10,754 | 50.5% | +75.9 | +64.9 | +1140.2 | +32.7 | 0 | 0 | yes | 22 / 501 / 89 | met |
| hsd_qr_row.2 | 83,068 | 0 | 10,878 | 50.7% | +104.2 | +65.7 | +1152.1 | +28.2 | 0 | 0 | yes | 33 / 387 / 132 | met |
| hsd_qr_row.3 | 82,934 | 0 | 10,835 | 50.5% | +115.8 | +72.7 | +1150.4 | +32.3 | 0 | 0 | yes | 45 / 408 / 168 | met |
| hsd_qr_row.0 | 69,047 | 0 | 8,491 | 56.7% | +359.1 | +50.3 | +1248.4 | +26.5 | 0 | 0 | yes | 25 / 319 / 102 | met |
| hsd_llr | 87,884 | 0 | 10,148 | 27.4% | +417.9 | +72.1 | +1531.1 | +30.3 | 0 | 0 | yes | 60 / 460 / 59 | met |
| hsd_ingest | 19,724 | 4 | 3,488 | 53.5% | +904.0 | +61.9 | +1261.9 | +26.1 | 0 | 0 | yes | 8 / 143 / 7 | met |
| hsd_dispatch | 18,550 | 0 | 2,198 | 66.9% | +299.7 | +25.2 | +961.6 | +21.8 | 0 | 0 | yes | 4 / 88 / 7 | met |
| hsd_egress | 17,553 | 0 | 2,386 | 52.2% | +1156.7 | +28.6 | +1369.5 | +26.3 | 0 | 0 | yes | 4 / 103 / 12 | met |
| hsd_alloc_ctrl | 7,731 | 0 | 1,105 | 49.7% | +858.8 | +32.0 | +1251.4 | +30.6 | 0 | 0 | yes | 12 / 195 / 8 | met |
| hsd_rob | 5,118 | 6 | 9,112 | 46.7% | +1197.1 | +62.3 | +1644.2 | +19.3 | 0 | 0 | yes | 2 / 75 / 2 | met |
| hsd_rstore | 2,751 | 6 | 1,654 | 51.8% | +1055.8 | +35.0 | +1318.8 | +12.7 | 0 | 0 | yes | 0 / 59 / 1 | met |

`make gate` runs `test_reset_x` and `test_smoke` on the synthesized block
from unknown values (`doc/verification.rst`, Gate level). The full netlist
(3,190,734 cells at the time) took more than 16 GB in the simulator and was
stopped, so the run uses a build with two engines (`make gate-netlist`,
1,227,110 cells on the final RTL, through the top's `ENGINES` parameter).
On the final RTL `test_reset_x` passed (94 s) and both tests of
`test_smoke` passed (1,441 and 818 s, beside other work on the machine).
The simulator's peak memory was not recorded in that run. Earlier runs of
the same build took about 9 GB.

## Measured results

Figures from the runs named in the last column. The throughput, latency and
accuracy rows use the recommended settings of `doc/interface.rst`
(minimum-residual order, adaptive radius with one sphere per layer under
scheme 1, clip level 127 with 3 fraction bits, average budget 64, cap 512,
POOL_MAX at its reset value of 1,024). Throughput and latency use four
back-to-back copies of a 52-PRB, two-symbol allocation at 4 layers and
256-QAM with the sink always ready. Every run of the table was made on the
final RTL, with three exceptions: the unit synthesis runs that the note under
their own table names, the layout rows that the Layout section names, and
`make measure HSD_FULL=1` and `make top-soak HSD_FULL=1 SEED=7`, which ran
on RTL that differs from the final one only in QR's padding of the slot
numbers that QR never reaches from reset. The coverage and mutant figures
come from the `.ci/run` on the final RTL.

| figure | target | measured | run |
| --- | --- | --- | --- |
| sustained cycles per RE, group 4, 10 / 20 / 30 dB | at most 4.19 | 4.143 / 4.161 / 4.000 | `make measure HSD_FULL=1` |
| sustained cycles per RE, group 12, 10 / 20 / 30 dB | at most 4.19 | 4.100 / 4.154 / 3.699 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 4, 10 / 20 / 30 dB | reported | 4.591 / 4.591 / 4.784 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 12, 10 / 20 / 30 dB | reported | 4.542 / 4.551 / 3.854 | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 4, 10 / 20 / 30 dB | at most 2,248 cycles | 850 / 987 / 1,937 cycles | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 12, 10 / 20 / 30 dB | at most 2,248 cycles | 804 / 1,192 / 2,188 cycles | `make measure HSD_FULL=1` |
| every RE within 4 C + 200 cycles of its last input beat, random and directed traffic | no RE later | no RE later, soak on seeds 1 to 3, 7 directed cases, and the full-size soak at seed 7 (worst 2,155 cycles against 2,248) | `make test`, `make top-latency`, `make top-soak HSD_FULL=1 SEED=7` |
| hard decisions off the exhaustive ML point, unlimited, radius none (4 layers 16-QAM, 2 layers 64- and 256-QAM, 480 REs each) | 0 | 0 / 0 / 0 | `make measure HSD_FULL=1` |
| LLRs within one LSB of floating-point max-log, same runs | at least 99% | 100% / 100% / 100% | `make measure HSD_FULL=1` |
| raw BER, 4 layers, 64-QAM, 20 dB, budget 64, 2,016 REs, against unlimited search | at most 1.15 x unlimited | 9.094e-3 against 7.957e-3 (1.14 x), 8 REs differ | `make measure HSD_FULL=1` |
| QR rate, 4 layers, every order mode | one group per 16 cycles | one group per 16 cycles | `make unit-qr` |
| QR latency from the pilot beat, natural and sorted / minimum residual | as stated in `doc/architecture.rst` | 64 / 97 cycles | `make unit-qr` |
| rotation latency and rate | 16 cycles, one RE per 2 cycles | 16 cycles, one RE per 2 cycles | `make unit-rotate` |
| every unit alone at the slow corner, 2.604 ns (table below) | slack at least 130 ps | +137 to +1,152 ps | `make synth-unit UNIT=name` |
| whole block at the slow corner, 2.604 ns | slack at least 0 | +78 ps at high effort, 3,415,481 cells, 440,177 flops, 643,543 um2 | `make synth` |
| every unit laid out at WC and BC, 2.604 ns | no negative setup or hold slack, no DRC violation, every net routed | the nine units other than QR and QR's six parts met, worst setup +75.9 ps, worst hold +12.7 ps (Layout); QR whole met too | `make pnr`, `make pnr-NAME`, `make pnr-hsd_qr` |
| routed units proved equal to their RTL | every unit | all 15 proved, and QR whole under the same key (Layout) | `make pnr`, `make pnr-NAME`, `make pnr-hsd_qr` |
| synthesized block passes a top-level test | passes | both smoke tests pass on a build with two engines | `make gate` |
| control outputs known after reset from unknown values | every control output | known on the two-engine netlist and on the RTL | `make gate`, `make rtl-reset_x` |
| line and branch coverage of the RTL, every cover point hit | at least 90% | 99.0% lines, 98.6% branches, every cover point hit | `make coverage` |
| mutants killed, proved equivalent or waived | every one of the table, at most two waived | 46 killed, 1 equivalent, 2 waived of 49 (M30 left the table when its line went) | `make mutants` |

Before the budget rule gained its tail, the same BER run gave 1.385e-2
(1.74 x), and before tightened pruning, skipping, the adaptive radius and
minimum-residual order it gave 4.2 x.

### Synthesis of each unit

Every unit synthesized on its own at the ASAP7 slow corner, 2.604 ns, built
for 95% of the period (`make synth-unit UNIT=name`, cells include the
memory macros).

| unit | cells | flops | area um2 | slack | worst path |
| --- | --- | --- | --- | --- | --- |
| `hsd_alloc_ctrl` | 6,754 | 1,674 | 1,010 | +443 ps | `re_valid_q1` to `nodes_total_q` |
| `hsd_ingest` | 13,713 | 3,773 | 2,927 | +219 ps | `held_valid_q` to `held_user_q` |
| `hsd_qr` | 736,618 | 92,117 | 110,890 | +153 ps | `u_select.best_rec_q` to `u_select.u_wchain.hm_re_q` |
| `hsd_rotate` | 103,124 | 16,245 | 15,232 | +167 ps | `prod_q1` to `half_q2` |
| `hsd_rstore` | 423 | 17 | 1,414 | +1,073 ps | `qr_rstore_entry` to `rstore_qr_ready` (ports) |
| `hsd_dispatch` | 10,183 | 2,711 | 1,488 | +146 ps | `credit_borrowed_q` to `dispatch_engine_topup_valid` |
| `hsd_engine` | 161,598 | 19,812 | 31,186 | +166 ps | `u_leaf.at_s3_q` to `u_leaf.gain_s4` |
| `hsd_llr` | 52,456 | 5,220 | 7,430 | +137 ps | `half_ctl_q1` to `lane_prod_lo_q2` |
| `hsd_rob` | 2,453 | 523 | 8,656 | +1,152 ps | `read_slot_q` to `rob_egress_rd_data` (port) |
| `hsd_egress` | 14,239 | 3,552 | 2,070 | +174 ps | `stage_count_q` to `rec_mem_q` |
| whole block, high effort | 3,415,481 | 440,177 | 643,543 | +78 ps | `u_qr.stall_q` to `u_qr.u_select.u_wchain.z_im_q` |

Every row is from the final RTL but rotation, the R store, the reorder
buffer and egress, whose rows are from earlier RTL that differs from the
final one only in its format and in package constants that these units do
not use. The whole block is built with high effort (`make synth`), the units
with the default effort. Built for the full period, where synthesis spends spare slack
on area, and before the leaf state was held in place and QR's delay lines
moved into register files, one engine took 137,738 cells, 15,669 flops and
+37 ps, and QR took 823,256 cells, 118,466 flops and +24 ps.

## Known issues

Each line is a missed target, a feature not built yet or a weakness found by
a probe, with its reason.

- `test_latency_stall_stamps` (`make top-latency`, listed in
  `dv/known_failures.txt`) fails its grant check. An RE that waits at the
  dispatcher for a context while a cap broadcast lowers its finish-by time
  keeps the grant formed before the broadcast (GRANT 512 in the test, where
  the engine cut it at 30 nodes). The engine still ends it at the lowered
  finish-by time, so its latency holds, but the rest of its average budget
  does not go back to the pool at dispatch and its status shows the untrimmed
  grant (algorithm note, Budget pool). The grant is formed when the RE
  enters the dispatcher's load register, and only its finish-by time
  follows a later broadcast.
- The budgeted-accuracy target is met on its measurement (1.13 x, `make
  measure HSD_FULL=1`) with little room, and it depends on the stimulus. The
  model's approximate schedule of the engines and the pool
  (`dv/model/topup_study.py`) puts the same allocation drawn from eight other
  seeds at 1.03 to 1.50 x, 1.19 x on average, because the four REs of a
  group share a bad channel and need long tails at once while P + B <=
  POOL_MAX holds the pool at 1,024 nodes. With an unbounded pool the model
  reaches 1.07 x. A larger POOL_MAX or a smaller top-up did not help
  clearly on the other seeds and is not recommended.
- The throughput target is read as the sustained rate between the second and
  fourth of four back-to-back copies of the allocation (design review DR11).
  Over one copy alone, from its first input beat to its last LLR beat, the
  block takes 3.855 to 4.783 cycles per RE, above 4.19 in five of the six
  runs (`make measure HSD_FULL=1`), because the pipeline's fill and drain
  count in full.
- The whole block meets 384 MHz in synthesis with +78 ps (`make synth`, at
  high effort), less than the 130 ps each unit keeps. At the default effort
  it missed by 26 ps on a squaring path inside an engine, which the engine's
  own run meets with +166 ps, because the block builds the engine once for
  its sixteen places and times it with the wires of the whole die. The
  attempts, registering the time base where it enters each engine and
  writing the level lists from registers in stage 4, moved the worst path
  but did not reach 130 ps (architecture note, Timing).
- One engine holds 19,812 flops, above the 16,000 it was sized for. The
  level lists are written from 1,170 stage-4 registers, for the timing of
  the whole block. Holding
  each context's leaf state in place needs two views of the next context's
  state (stages 1 and 2) so that the bound unit reads it without a context
  select, 2,720 flops that load every cycle where 5,568 did before. The
  platform has no clock-gate cell, so the held state still sees every clock
  edge, and the saving is in data switching only.
- QR holds 92,117 flops. The order tree's Schur-complement buffers (about
  15,000 flops) stay in flops, because each is read at two or three short
  delays, where a register file would cost more area than it saves. The
  record buffer uses 16 of the 64 entries of each of its 13 register files.
- At 30 dB the worst RE latency of `make measure HSD_FULL=1` at group 12
  comes within 61 cycles of the bound (2,187 against 2,248 cycles). A few
  hard REs draw the pool up to their cap, and every RE behind them waits in
  the reorder buffer (architecture note, Latency at high SNR).
- The dispatcher trims a grant by the turns that fit before the finish-by
  time as seen at dispatch, and the engine cuts by its own turn timing, so a
  trimmed RE can end cut one or two nodes below its grant.
- Minimum-residual order, which the recommended settings use, needs more
  nodes than sorted QR on the model's 4-layer, 64-QAM, 20 dB channels (mean
  852 against 677 per RE unlimited with fixed clipping, `make model-test`,
  `test_order.test_node_count_by_order`). The order is scored on the group's
  pilot only.
- Exact ML can miss on near-ties. R and yh are rounded to integers, and the
  model's campaigns found about 2 REs in 15,000 at 10 dB whose two best
  points differ by less than that rounding. The exactness runs of `make
  measure` met the target.
- With the adaptive radius and one sphere over all bits, every new ML point
  sets the sphere itself, so RADIUS 2 and 3 give the same results.
- A loaded context spends L - 1 set-up turns and one completion turn that
  count no nodes, so an RE at grant 64 and 4 layers takes 65 turns of the 67
  that line rate leaves.
- Layout covers each unit, not the block, and the logic of `hsd_top`
  between the units is not laid out. QR's own logic around its six parts
  (input, Gram products, delay lines and output) is laid out only in the
  whole-unit run of `make pnr-hsd_qr`, which is not part of `make pnr`. The
  flow stops before the GDS merge.
- The gate-level runs use a build with two engines, because the full netlist
  took more than 16 GB in the simulator.
- The QR testbench's check of a group that leaves early was not shown on an
  RTL fault. Each fault that moved a group earlier also broke its data or
  delayed later groups, which other checks caught first (verification note,
  Unit testbenches).
- Coverage counts the second copy of the engine's bound unit, which its
  checker runs with the tail switch held off, together with the real one.
- Mutants M31 and M60 are waived, the most the table allows
  (`dv/mutants/waived.txt`).
- While the time base is stopped by an output stall, a searching context's
  reach grows by one every turn, so a top-up served during a stall can run
  past the reach after it, and the RE then ends cut with lent nodes unused
  (design review, Review of the completion order).
- Soft input, the first item of the requirements' later work, is not built.
  Its model and study are in `dv/model/soft_model.py` and
  `dv/model/soft_study.py` (`doc/soft_input_study.rst`). No variant of the
  study meets the soft budgeted-accuracy target on every draw.
