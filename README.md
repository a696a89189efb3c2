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

## Use

The test command is

```
make lint elab test
```

and CI (`.ci/run`) runs it, then `make formal`, `make mutants` and
`make coverage`.

`make test` runs the reference model's self-tests, every unit testbench and
the top-level tests on the simulator and fails on any failure not listed in
`dv/known_failures.txt`. Other targets: `make measure` (the requirements'
figures, reduced sizes, or `HSD_FULL=1` for the full sizes), `make formal`,
`make coverage`, `make mutants`, `make synth`, `make synth-unit UNIT=name`,
`make unit-NAME`, `make top-NAME`, `make pnr` and `make gate` (both below).
Every synthesis run builds for 95% of the period and reports its slack
against the full 2.604 ns, so a unit that meets keeps about 130 ps for the
wires of its layout.
The tools behind each step and their versions are listed in
`tools/README.rst`.

## Layout

`make pnr` runs outside CI. It synthesizes each unit with the layout
constraints of `pnr/constraints.sdc`, lays it out with the router under the
stock OpenROAD-flow-scripts on ASAP7 with the settings of `pnr/config.mk`,
proves the routed netlist equal to the unit's RTL and then writes
`build/pnr/table.md` with `pnr/report.py`, which fails on a missed figure or
on a report it cannot read. `make pnr-NAME` runs one unit. The block is about
3.5 million cells, so it is laid out unit by unit at full size, and the block
as a whole is not laid out.

- Every unit of `rtl/hsd.f` but QR is laid out whole. The engine is laid out
  once for its sixteen copies, with its 40 register-file macros.
- QR is laid out as its four Cholesky rows, its order tree and its
  selection, each with the parameters it has inside QR. QR's own logic
  around them (input, Gram banks, delay lines and output) is not laid out
  on its own.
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
  registers free and the macros compared at their pins.

The table is `pnr/report.py`'s from `make pnr-NAME` runs of each unit on the
final RTL. Cells leave out taps and fillers and count the macros, slack is
the worst of every path group at 2.604 ns, and times are wall seconds on 3
cores (4 for the engine).

| unit | cells | macros | area um2 | utilization | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | unrouted | equivalent | synthesis / layout / proof s | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hsd_alloc_ctrl | 7,571 | 0 | 1,089 | 49.7% | +746.8 | +26.5 | +1240.0 | +21.9 | 0 | 0 | yes | 2 / 46 / 2 | met |
| hsd_rstore | 2,751 | 6 | 1,654 | 51.8% | +1055.8 | +35.0 | +1318.8 | +12.7 | 0 | 0 | yes | 0 / 40 / 1 | met |
| hsd_rob | 5,118 | 6 | 9,112 | 46.7% | +1197.1 | +62.3 | +1644.2 | +19.3 | 0 | 0 | yes | 1 / 44 / 1 | met |
| hsd_egress | 17,553 | 0 | 2,386 | 52.2% | +1156.7 | +28.6 | +1369.5 | +26.3 | 0 | 0 | yes | 2 / 57 / 6 | met |
| hsd_dispatch | 18,305 | 0 | 2,169 | 66.1% | +285.1 | +26.6 | +959.9 | +23.5 | 0 | 0 | yes | 2 / 48 / 4 | met |
| hsd_ingest | 17,624 | 4 | 3,330 | 51.3% | +842.1 | +36.6 | +1495.7 | +9.7 | 0 | 0 | yes | 2 / 97 / 7 | met |
| hsd_llr | 84,742 | 0 | 9,869 | 28.3% | +369.2 | +75.8 | +1021.4 | +35.6 | 0 | 0 | yes | 16 / 172 / 34 | met |
| hsd_engine | 192,101 | 40 | 33,984 | 49.4% | +154.6 | +62.9 | +1189.2 | +17.2 | 0 | 0 | yes | 58 / 825 / 149 | met |

The rows below come from the same make functions on the RTL before this
round of changes to QR and to the shared package types, so these units are
still to be laid out again on the final RTL. Row 3 of QR misses by
6 ps in its own synthesis with the layout's port budgets, so `make
pnr-hsd_qr_row.3` stops there; it was laid out and proved from that netlist
and met. The proof of QR's new order tree (271,086 cells, WC +203 ps setup,
+70 ps hold, BC +1,192 ps and +27 ps, no DRC, all routed) had no answer after
1,248 s and was stopped, so it is not proved.

| unit | cells | macros | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | unrouted | equivalent | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hsd_rotate | 121,170 | 0 | +209.8 | +60.4 | +1,231.3 | +19.2 | 0 | 0 | yes | met |
| hsd_qr_row.0 | 73,717 | 0 | +70.9 | +41.0 | +1,125.3 | +24.3 | 0 | 0 | yes | met |
| hsd_qr_row.1 | 106,744 | 0 | +72.0 | +57.9 | +1,132.0 | +25.8 | 0 | 0 | yes | met |
| hsd_qr_row.2 | 109,826 | 0 | +42.2 | +55.6 | +1,105.0 | +26.5 | 0 | 0 | yes | met |
| hsd_qr_row.3 | 103,864 | 0 | +28.9 | +38.7 | +1,086.3 | +25.5 | 0 | 0 | yes | met |
| hsd_qr_select | 319,459 | 0 | +90.8 | +48.2 | +1,143.2 | +17.4 | 0 | 0 | yes | met |
| hsd_qr_tree | 263,279 | 0 | +245.3 | +61.7 | +1,230.2 | +20.3 | 0 | 0 | yes | met |

`make gate` runs `test_reset_x` and `test_smoke` on the synthesized block
from unknown values (`doc/verification.rst`, Gate level). The full netlist
(3,190,734 cells at the time) took over 16 GB in the simulator and was
stopped, so the run uses a build with two engines (`make gate-netlist`,
1,275,271 cells, through the top's `ENGINES` parameter). On it both smoke
tests passed (1,591 and 744 s), on the RTL before the tail rule and before
both `tlast` outputs of egress gained their reset, where `test_reset_x`
failed on them. It has not been run on the final RTL.


## Measured results

Figures from the runs named in the last column. The throughput, latency and
accuracy rows use the recommended settings of `doc/interface.rst`
(minimum-residual order, adaptive radius with one sphere per layer under
scheme 1, clip level 127 with 3 fraction bits, average budget 64, cap 512,
POOL_MAX at its reset value of 1,024). Throughput and latency use four
back-to-back copies of a 52-PRB, two-symbol allocation at 4 layers and
256-QAM with the sink always ready. The `make measure HSD_FULL=1` run was
made on the RTL before the last two engine changes (stage-3 fields picked in
stage 2, and the leaf's unread forcing dropped), which change no value or
cycle at the engine's ports, as its testbench and the top-level tests show.

| figure | target | measured | run |
| --- | --- | --- | --- |
| sustained cycles per RE, group 4, 10 / 20 / 30 dB | at most 4.19 | 4.129 / 4.161 / 4.000 | `make measure HSD_FULL=1` |
| sustained cycles per RE, group 12, 10 / 20 / 30 dB | at most 4.19 | 4.106 / 4.135 / 3.698 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 4, 10 / 20 / 30 dB | reported | 4.639 / 4.588 / 4.783 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 12, 10 / 20 / 30 dB | reported | 4.533 / 4.595 / 3.855 | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 4, 10 / 20 / 30 dB | at most 2,248 cycles | 848 / 924 / 1,974 cycles | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 12, 10 / 20 / 30 dB | at most 2,248 cycles | 1,014 / 1,194 / 2,187 cycles | `make measure HSD_FULL=1` |
| hard decisions off the exhaustive ML point, unlimited, radius none (4 layers 16-QAM, 2 layers 64- and 256-QAM, 480 REs each) | 0 | 0 / 0 / 0 | `make measure HSD_FULL=1` |
| LLRs within one LSB of floating-point max-log, same runs | at least 99% | 100% / 100% / 100% | `make measure HSD_FULL=1` |
| raw BER, 4 layers, 64-QAM, 20 dB, budget 64, 2,016 REs, against unlimited search | at most 1.15 x unlimited | 9.011e-3 against 7.957e-3 (1.13 x), 8 REs differ | `make measure HSD_FULL=1` |
| QR rate, 4 layers, every order mode | one group per 16 cycles | one group per 16 cycles | `make unit-qr` |
| QR latency from the pilot beat, natural and sorted / minimum residual | as stated in `doc/architecture.rst` | 64 / 97 cycles | `make unit-qr` |
| rotation latency and rate | 16 cycles, one RE per 2 cycles | 16 cycles, one RE per 2 cycles | `make unit-rotate` |
| every unit alone at the slow corner, 2.604 ns (table below) | slack at least 130 ps | +133 to +1,152 ps | `make synth-unit UNIT=name` |
| whole block at the slow corner, 2.604 ns | slack at least 0 | +65 ps, 3,452,992 cells, 420,121 flops, 639,200 um2 | `make synth` |
| every unit laid out at WC and BC, 2.604 ns | no negative setup or hold slack, no DRC violation, every net routed | 8 units on the final RTL and 7 parts on the earlier RTL met (Layout); rotation and QR's parts are still to be laid out on the final RTL | `make pnr-NAME` |
| routed units proved equal to their RTL | every unit | the same 15 layouts proved; QR's new order tree undecided | `make pnr-NAME` |
| synthesized block passes a top-level test | passes | smoke passes on a build with two engines | `make gate` |
| control outputs known after reset from unknown values | every control output | known on the RTL (`make rtl-reset_x`, part of `make test`); the gate-level run was before both `tlast` outputs gained their reset | `make rtl-reset_x` |
| line and branch coverage of the RTL, every cover point hit | at least 90% | 98.9% lines, 98.7% branches, every cover point hit | `make coverage` |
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
| `hsd_ingest` | 13,609 | 3,770 | 2,915 | +185 ps | `held_valid_q` to `rx_admit_q` |
| `hsd_qr` | 739,338 | 92,117 | 111,078 | +178 ps | `u_select.best_rec_q` to `u_select.u_wchain.y_re_q` |
| `hsd_rotate` | 103,124 | 16,245 | 15,232 | +167 ps | `prod_q1` to `half_q2` |
| `hsd_rstore` | 423 | 17 | 1,414 | +1,073 ps | `qr_rstore_entry` to `rstore_qr_ready` (ports) |
| `hsd_dispatch` | 10,168 | 2,703 | 1,485 | +133 ps | `credit_borrowed_q` to `dispatch_engine_topup_nodes` |
| `hsd_engine` | 160,048 | 18,565 | 30,815 | +149 ps | `u_leaf.at_s3_q` to `u_leaf.gain_s4` |
| `hsd_llr` | 49,254 | 5,140 | 6,977 | +135 ps | `hold_phase_q0` to `lane_delta_q1` |
| `hsd_rob` | 2,453 | 523 | 8,656 | +1,152 ps | `read_slot_q` to `rob_egress_rd_data` (port) |
| `hsd_egress` | 14,239 | 3,552 | 2,070 | +174 ps | `stage_count_q` to `rec_mem_q` |
| whole block | 3,452,992 | 420,121 | 639,200 | +65 ps | `u_ingest.now_q` to an engine's `u_topup.topup_need_q` |

The whole block is from the final RTL. The engine and egress rows are from
the RTL one change before it (the leaf's unread forcing dropped), and the
other units from the same RTL, where they have not changed since.
Before this round of work one engine took 137,738 cells, 15,669 flops and
+37 ps, and QR 823,256 cells, 118,466 flops and +24 ps, both built for the
full period, where synthesis spends spare slack on area.

## Known issues

Each line is a missed target, a feature not built yet or a weakness found by
a probe, with its reason.

- The budgeted-accuracy target is met on its measurement (1.13 x, `make
  measure HSD_FULL=1`) with little room, and it depends on the stimulus. The
  model's approximate schedule of the engines and the pool
  (`dv/model/topup_study.py`) puts the same allocation drawn from eight other
  seeds at 1.03 to 1.50 x, 1.19 x on average, because the four REs of a
  group share a bad channel and need long tails at once while P + B <=
  POOL_MAX holds the pool at 1,024 nodes. With an unbounded pool the model
  reaches 1.07 x. A larger POOL_MAX or a smaller top-up did not help
  clearly on the other seeds and is not recommended.
- The whole block meets 384 MHz in synthesis with +65 ps (`make synth`),
  less than the 130 ps each unit keeps, on a path from the time base in
  ingest into an engine's top-up unit that crosses the border of the engine,
  which synthesis builds once for its sixteen places. The figure swings by
  tens of picoseconds between nearby versions: one change earlier the same
  run missed by 3 ps.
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
- At 30 dB the worst RE latency at group 12 comes within 61 cycles of the
  bound (2,187 against 2,248 cycles, `make measure HSD_FULL=1`). A few hard
  REs draw the pool up to their cap, and every RE behind them waits in the
  reorder buffer (architecture note, Latency at high SNR). The finish-by
  time keeps the bound.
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
- Layout covers each unit, not the block. Rotation and QR's parts were laid
  out on the RTL before this round of changes and are still to be laid out
  again (Layout, above), QR is laid out as six parts without its own logic
  around them, the proof of QR's new order tree was stopped undecided, and
  `make pnr` has not run as one call.
- The gate-level runs use a build with two engines, because the full netlist
  took more than 16 GB in the simulator. They ran before both `tlast`
  outputs of egress gained their reset, which `make rtl-reset_x` now shows
  known on the RTL.
- The QR testbench's check of a group that leaves early was not shown on an
  RTL fault. Each fault that moved a group earlier also broke its data or
  delayed later groups, which other checks caught first (`doc/verification.rst`).
- The engine testbench's expected count of a cut RE assumes that context c
  turns in the cycles whose count since reset is c modulo 4. The architecture
  note fixes the rotation but not its phase after reset.
- Mutants M31 and M60 are waived, the most the table allows
  (`dv/mutants/waived.txt`).
- Release 1.0 is not declared: the layout, the equivalence proofs and the
  gate-level runs have not all been made on the final RTL.
