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
  output-paced admission, and a 512-slot reorder buffer. An RE that has spent
  its own average budget goes on in its tail, where only nodes that can still
  improve its ML point pass, so the pool's top-ups go to REs whose hard
  decision can still change (status bit TAIL, counter TAIL_COUNT).
- LLR formation with rounding, one-step minimum and clip level, layer
  de-permutation and NR bit order, dense packing with a partial-beat flush,
  and an optional per-RE status stream.

The interface is specified in `doc/interface.rst`, the arithmetic in
`doc/algorithm.rst`, the units in `doc/architecture.rst`, the review of the
plan in `doc/design_review.rst` and the verification in
`doc/verification.rst` and `doc/test_plan.rst`.

## Release

This is release 1.0. Every feature of the specification is in, no known
issue is data corruption or a hang, and every check of the requirements ran
on the final RTL: lint, elaboration, the tests, formal proofs, coverage,
mutants, the measured figures, synthesis of the full block, layout unit by
unit with the proofs of the routed netlists, and the gate-level tests. The
known issues below remain, among them three cases past the latency bound.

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
model's self-tests, every unit testbench, the top-level tests and the reset
test from unknown values (`make rtl-reset_x`) on the simulator and fails on
any failure not listed in `dv/known_failures.txt`. Other targets: `make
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
  stand for QR in the table. QR was also laid out whole once, by `make
  pnr-hsd_qr` on the same RTL: 812,449 cells with 25 macros, 117,147 um2 at
  47.9%, WC setup +307.9 ps and hold +60.2 ps, BC setup +1,299.8 ps and hold
  +15.3 ps, no DRC violation and every net routed. Its proof with the key
  of `make pnr` had no answer after 3,720 s and was stopped. With the
  RTL's unknown values taken as any value, in a copy of the proof's job
  with only that setting changed, the routed netlist was proved equal to the
  RTL in 802 s.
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

The table is `pnr/report.py`'s from `make pnr PNR_JOBS=3 PNR_CORES=3` on
the final RTL. That call laid out thirteen units and kept the engine and
rotation from an earlier call on the same RTL files. Cells leave out taps
and fillers and count the macros, slack is the worst of every path group at
2.604 ns, and times are wall seconds with up to three units at once on 8
cores.

| unit | cells | macros | area um2 | utilization | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | unrouted | equivalent | synthesis / layout / proof s | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hsd_qr_tree | 274,714 | 0 | 36,777 | 49.5% | +228.2 | +60.2 | +1226.4 | +22.0 | 0 | 0 | yes | 83 / 1135 / 506 | met |
| hsd_qr_select | 271,246 | 25 | 41,330 | 51.6% | +127.5 | +24.6 | +1189.5 | +27.0 | 0 | 0 | yes | 77 / 1384 / 781 | met |
| hsd_engine | 192,101 | 40 | 33,984 | 49.4% | +154.6 | +62.9 | +1189.2 | +17.2 | 0 | 0 | yes | 62 / 562 / 210 | met |
| hsd_rotate | 123,213 | 0 | 16,974 | 50.3% | +244.4 | +62.6 | +1258.6 | +21.5 | 0 | 0 | yes | 17 / 274 / 84 | met |
| hsd_qr_row.1 | 81,821 | 0 | 10,754 | 50.5% | +75.9 | +64.9 | +1140.2 | +32.7 | 0 | 0 | yes | 22 / 501 / 89 | met |
| hsd_qr_row.2 | 83,068 | 0 | 10,878 | 50.7% | +104.2 | +65.7 | +1152.1 | +28.2 | 0 | 0 | yes | 33 / 387 / 132 | met |
| hsd_qr_row.3 | 82,934 | 0 | 10,835 | 50.5% | +115.8 | +72.7 | +1150.4 | +32.3 | 0 | 0 | yes | 45 / 408 / 168 | met |
| hsd_qr_row.0 | 69,047 | 0 | 8,491 | 56.7% | +359.1 | +50.3 | +1248.4 | +26.5 | 0 | 0 | yes | 25 / 319 / 102 | met |
| hsd_llr | 84,742 | 0 | 9,869 | 28.3% | +369.2 | +75.8 | +1021.4 | +35.6 | 0 | 0 | yes | 22 / 440 / 30 | met |
| hsd_ingest | 17,589 | 4 | 3,323 | 51.2% | +893.4 | +52.1 | +1501.2 | +8.2 | 0 | 0 | yes | 10 / 103 / 7 | met |
| hsd_dispatch | 18,305 | 0 | 2,169 | 66.1% | +285.1 | +26.6 | +959.9 | +23.5 | 0 | 0 | yes | 4 / 85 / 7 | met |
| hsd_egress | 17,553 | 0 | 2,386 | 52.2% | +1156.7 | +28.6 | +1369.5 | +26.3 | 0 | 0 | yes | 4 / 103 / 12 | met |
| hsd_alloc_ctrl | 7,571 | 0 | 1,089 | 49.7% | +746.8 | +26.5 | +1240.0 | +21.9 | 0 | 0 | yes | 1 / 78 / 4 | met |
| hsd_rob | 5,118 | 6 | 9,112 | 46.7% | +1197.1 | +62.3 | +1644.2 | +19.3 | 0 | 0 | yes | 2 / 75 / 2 | met |
| hsd_rstore | 2,751 | 6 | 1,654 | 51.8% | +1055.8 | +35.0 | +1318.8 | +12.7 | 0 | 0 | yes | 0 / 59 / 1 | met |

`make gate` runs `test_reset_x` and `test_smoke` on the synthesized block
from unknown values (`doc/verification.rst`, Gate level). The full netlist
(3,190,734 cells at the time) took more than 16 GB in the simulator and was
stopped, so the run uses a build with two engines (`make gate-netlist`,
1,222,746 cells, through the top's `ENGINES` parameter). On the final RTL,
`test_reset_x` passed (28 s) and both tests of `test_smoke` passed (869 and
538 s), with a peak of about 9 GB in the simulator.

## Measured results

Figures from the runs named in the last column. The throughput, latency and
accuracy rows use the recommended settings of `doc/interface.rst`
(minimum-residual order, adaptive radius with one sphere per layer under
scheme 1, clip level 127 with 3 fraction bits, average budget 64, cap 512,
POOL_MAX at its reset value of 1,024). Throughput and latency use four
back-to-back copies of a 52-PRB, two-symbol allocation at 4 layers and
256-QAM with the sink always ready. Every run of the table was made on the
final RTL, but for the unit synthesis runs that the note under their own
table names, and the coverage and mutant figures come from the `.ci/run` on
it.

| figure | target | measured | run |
| --- | --- | --- | --- |
| sustained cycles per RE, group 4, 10 / 20 / 30 dB | at most 4.19 | 4.129 / 4.161 / 4.000 | `make measure HSD_FULL=1` |
| sustained cycles per RE, group 12, 10 / 20 / 30 dB | at most 4.19 | 4.106 / 4.135 / 3.698 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 4, 10 / 20 / 30 dB | reported | 4.639 / 4.588 / 4.783 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 12, 10 / 20 / 30 dB | reported | 4.533 / 4.595 / 3.855 | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 4, 10 / 20 / 30 dB | at most 2,248 cycles | 848 / 924 / 1,974 cycles | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 12, 10 / 20 / 30 dB | at most 2,248 cycles | 1,014 / 1,194 / 2,187 cycles | `make measure HSD_FULL=1` |
| every RE within 4 C + 200 cycles of its last input beat, random and directed traffic | no RE later | REs up to 23 cycles late in three cases (Known issues) | `make top-soak` |
| hard decisions off the exhaustive ML point, unlimited, radius none (4 layers 16-QAM, 2 layers 64- and 256-QAM, 480 REs each) | 0 | 0 / 0 / 0 | `make measure HSD_FULL=1` |
| LLRs within one LSB of floating-point max-log, same runs | at least 99% | 100% / 100% / 100% | `make measure HSD_FULL=1` |
| raw BER, 4 layers, 64-QAM, 20 dB, budget 64, 2,016 REs, against unlimited search | at most 1.15 x unlimited | 9.011e-3 against 7.957e-3 (1.13 x), 8 REs differ | `make measure HSD_FULL=1` |
| QR rate, 4 layers, every order mode | one group per 16 cycles | one group per 16 cycles | `make unit-qr` |
| QR latency from the pilot beat, natural and sorted / minimum residual | as stated in `doc/architecture.rst` | 64 / 97 cycles | `make unit-qr` |
| rotation latency and rate | 16 cycles, one RE per 2 cycles | 16 cycles, one RE per 2 cycles | `make unit-rotate` |
| every unit alone at the slow corner, 2.604 ns (table below) | slack at least 130 ps | +133 to +1,152 ps | `make synth-unit UNIT=name` |
| whole block at the slow corner, 2.604 ns | slack at least 0 | +29 ps, 3,457,679 cells, 420,122 flops, 639,654 um2 | `make synth` |
| every unit laid out at WC and BC, 2.604 ns | no negative setup or hold slack, no DRC violation, every net routed | the nine units other than QR and QR's six parts met, worst setup +75.9 ps, worst hold +8.2 ps (Layout); QR whole met too | `make pnr`, `make pnr-hsd_qr` |
| routed units proved equal to their RTL | every unit | all 15 proved; QR whole only with the RTL's unknown values as any value (Layout) | `make pnr` |
| synthesized block passes a top-level test | passes | both smoke tests pass on a build with two engines | `make gate` |
| control outputs known after reset from unknown values | every control output | known on the two-engine netlist and on the RTL | `make gate`, `make rtl-reset_x` |
| line and branch coverage of the RTL, every cover point hit | at least 90% | 99.0% lines, 98.6% branches, every cover point hit | `make coverage` |
| mutants killed, proved equivalent or waived | every one of the table, at most two waived | 47 killed, 1 equivalent, 2 waived of 50 | `make mutants` |

Before the budget rule gained its tail, the same BER run gave 1.385e-2
(1.74 x), and before tightened pruning, skipping, the adaptive radius and
minimum-residual order it gave 4.2 x.

### Synthesis of each unit

Every unit synthesized on its own at the ASAP7 slow corner, 2.604 ns, built
for 95% of the period (`make synth-unit UNIT=name`, cells include the
memory macros).

| unit | cells | flops | area um2 | slack | worst path |
| --- | --- | --- | --- | --- | --- |
| `hsd_alloc_ctrl` | 6,643 | 1,653 | 993 | +311 ps | `re_valid_q1` to `nodes_total_q` |
| `hsd_ingest` | 13,605 | 3,771 | 2,915 | +223 ps | `held_valid_q` to `held_user_q` |
| `hsd_qr` | 737,291 | 92,117 | 110,839 | +172 ps | `step_q` to `u_tree.u_level1.s_out` |
| `hsd_rotate` | 103,124 | 16,245 | 15,232 | +167 ps | `prod_q1` to `half_q2` |
| `hsd_rstore` | 423 | 17 | 1,414 | +1,073 ps | `qr_rstore_entry` to `rstore_qr_ready` (ports) |
| `hsd_dispatch` | 10,168 | 2,703 | 1,485 | +133 ps | `credit_borrowed_q` to `dispatch_engine_topup_nodes` |
| `hsd_engine` | 160,373 | 18,565 | 30,830 | +186 ps | `u_leaf.at_s3_q` to `u_leaf.gain_s4` |
| `hsd_llr` | 49,254 | 5,140 | 6,977 | +135 ps | `hold_phase_q0` to `lane_delta_q1` |
| `hsd_rob` | 2,453 | 523 | 8,656 | +1,152 ps | `read_slot_q` to `rob_egress_rd_data` (port) |
| `hsd_egress` | 14,239 | 3,552 | 2,070 | +174 ps | `stage_count_q` to `rec_mem_q` |
| whole block | 3,457,679 | 420,122 | 639,654 | +29 ps | `u_ingest.now_q` to an engine's `u_topup.topup_need_q` |

The whole block, QR, ingest, the engine and egress are from the final RTL,
and the other units from earlier RTL that differs from the final one only in
its format. Built for the full period, where synthesis spends spare slack
on area, and before the leaf state was held in place and QR's delay lines
moved into register files, one engine took 137,738 cells, 15,669 flops and
+37 ps, and QR took 823,256 cells, 118,466 flops and +24 ps.

## Known issues

Each line is a missed target, a feature not built yet or a weakness found by
a probe, with its reason.

- The latency target is missed in three cases found by the soak test (`make
  top-soak`). REs leave up to 13 cycles past 4 C + 200 in
  `test_soak_latency_cap_drop`, up to 4 cycles past it in
  `test_soak_latency_cap_broadcast_burst` (both listed in
  `dv/known_failures.txt`) and up to 23 cycles past it in
  `test_soak_random_mix` with `HSD_FULL=1 SEED=7`. In each case REs cut at
  their finish-by time need more than the 72 cycles that it leaves them to
  reach the output. Completions reach the LLR unit in an order that ignores
  their age (lowest context first in each engine, round robin over the
  engines), so the oldest cut RE can wait behind younger ones (architecture
  note, Rate and latency budget). Handing completions over oldest first, in
  the engines and in the LLR unit, met all three cases when tried on a copy
  of the RTL. It changes the completion handshake and is not built. The runs
  of `make measure` meet the target.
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
- The whole block meets 384 MHz in synthesis with +29 ps (`make synth`),
  less than the 130 ps each unit keeps, on a path from the time base in
  ingest into an engine's top-up unit that crosses the border of the engine,
  which synthesis builds once for its sixteen places. The figure swings by
  tens of picoseconds between nearby versions: the RTL before the last
  changes to ingest and QR gave +65 ps, and one change before that missed
  by 3 ps.
- One engine holds 18,565 flops, above the 16,000 it was sized for. Holding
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
  whole-unit run, whose routed netlist is proved equal to the RTL only with
  the RTL's unknown values taken as any value (Layout). Five reads in that
  logic (`rtl/hsd_qr.sv`) index QR's 6-entry slot records with 3-bit
  counters. The counters never pass 5 from reset, but the proof starts from
  any register state, where the RTL reads an unknown value that no netlist
  can equal under the key of `make pnr`. QR's parts had the same reads
  before they were given defined values. The flow stops before the
  GDS merge.
- The gate-level runs use a build with two engines, because the full netlist
  took more than 16 GB in the simulator.
- The QR testbench's check of a group that leaves early was not shown on an
  RTL fault. Each fault that moved a group earlier also broke its data or
  delayed later groups, which other checks caught first (verification note,
  Unit testbenches).
- The engine testbench's expected count of a cut RE assumes that context c
  turns in the cycles whose count since reset is c modulo 4. The architecture
  note fixes the rotation but not its phase after reset.
- Coverage counts the second copy of the engine's bound unit, which its
  checker runs with the tail switch held off, together with the real one.
- Mutants M31 and M60 are waived, the most the table allows
  (`dv/mutants/waived.txt`).
