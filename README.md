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
  output-paced admission, and a 512-slot reorder buffer.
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
The tools behind each step and their versions are listed in
`tools/README.rst`.

## Layout

`make pnr` runs outside CI. It synthesizes each unit with the layout
constraints of `pnr/constraints.sdc`, lays it out with the router under the
stock OpenROAD-flow-scripts on ASAP7 with the settings of `pnr/config.mk`,
proves the routed netlist equal to the unit's RTL and then writes
`build/pnr/table.md` with `pnr/report.py`, which fails on a missed figure or
on a report it cannot read. `make pnr-NAME` runs one unit. The block is about
3.2 million cells, so it is laid out unit by unit at full size, and the block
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

The table below is `pnr/report.py`'s, from one `make pnr-NAME` run of each
unit on the RTL before the engine held its leaf state in place, QR moved its
delay lines into register files and ingest and egress changed for timing.
The engine, QR's parts, ingest and egress are therefore to be laid out again,
and so are the dispatcher and the engine once the tail rule is in. Cells leave out taps and fillers and count the macros, slack is the
worst of every path group at 2.604 ns, and times are wall seconds on 4 cores.

| unit | cells | macros | area um2 | utilization | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | unrouted | equivalent | synthesis / layout / proof s | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hsd_alloc_ctrl | 7,445 | 0 | 1,066 | 49.7% | +641.0 | +30.4 | +1266.9 | +22.7 | 0 | 0 | yes | 1 / 44 / 4 | met |
| hsd_rstore | 2,822 | 6 | 1,657 | 51.9% | +847.5 | +35.0 | +1222.3 | +12.5 | 0 | 0 | yes | 1 / 75 / 2 | met |
| hsd_rob | 5,134 | 6 | 9,096 | 46.6% | +1134.7 | +46.8 | +1630.7 | +15.0 | 0 | 0 | yes | 1 / 69 / 3 | met |
| hsd_egress | 17,539 | 0 | 2,420 | 50.5% | +1065.5 | +27.0 | +1323.1 | +26.4 | 0 | 0 | yes | 4 / 72 / 15 | met |
| hsd_llr | 84,061 | 0 | 9,672 | 28.0% | +323.6 | +72.2 | +1004.5 | +32.8 | 0 | 0 | yes | 11 / 200 / 20 | met |
| hsd_dispatch | 18,563 | 0 | 2,195 | 67.2% | +200.7 | +34.0 | +945.5 | +28.7 | 0 | 0 | yes | 3 / 62 / 5 | met |
| hsd_rotate | 121,170 | 0 | 16,715 | 50.1% | +209.8 | +60.4 | +1231.3 | +19.2 | 0 | 0 | yes | 21 / 783 / 231 | met |
| hsd_ingest | 17,507 | 4 | 3,319 | 50.8% | +555.3 | +45.2 | +1399.9 | +9.3 | 0 | 0 | yes | 3 / 184 / 8 | met |
| hsd_engine | 166,669 | 40 | 30,850 | 49.5% | +194.2 | +40.3 | +1255.4 | +11.4 | 0 | 0 | yes | 49 / 714 / 255 | met |
| hsd_qr_row.0 | 73,717 | 0 | 8,969 | 56.4% | +70.9 | +41.0 | +1125.3 | +24.3 | 0 | 0 | yes | 8 / 143 / 45 | met |
| hsd_qr_row.1 | 106,744 | 0 | 13,443 | 53.4% | +72.0 | +57.9 | +1132.0 | +25.8 | 0 | 0 | yes | 20 / 199 / 96 | met |
| hsd_qr_row.2 | 109,826 | 0 | 13,698 | 54.7% | +42.2 | +55.6 | +1105.0 | +26.5 | 0 | 0 | yes | 18 / 305 / 83 | met |
| hsd_qr_row.3 | 103,864 | 0 | 13,181 | 52.8% | +28.9 | +38.7 | +1086.3 | +25.5 | 0 | 0 | yes | 974 / 157 / 53 | met |
| hsd_qr_select | 319,459 | 0 | 44,033 | 50.2% | +90.8 | +48.2 | +1143.2 | +17.4 | 0 | 0 | yes | 49 / 582 / 312 | met |
| hsd_qr_tree | 263,279 | 0 | 35,677 | 49.3% | +245.3 | +61.7 | +1230.2 | +20.3 | 0 | 0 | yes | 33 / 351 / 178 | met |

Row 3 of QR misses in its own synthesis (known issues), so `make
pnr-hsd_qr_row.3` stops there. It was laid out and proved from that netlist
with the same functions, and its synthesis time includes 15 minutes of
waiting for the layout before it. The runs of rstore, reorder buffer, egress
and rotation came before synthesis kept its stages, so they were proved
without hints. Rotation's proof was stopped after 17 minutes and rerun alone
(`make pnr-proof-hsd_rotate`) with the stages of a second synthesis, whose
netlist was the same byte for byte. `make pnr` itself, all units in one
call, has not been run.

On the merged RTL egress and ingest were laid out again and the order tree
of QR was laid out, with QR's new context count of 6:

| unit | cells | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | unrouted | equivalent | synthesis / layout / proof s |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hsd_egress | 17,233 | +1135.2 | +26.9 | +1359.7 | +27.0 | 0 | 0 | yes | 2 / 54 / 7 |
| hsd_ingest | 17,624 | +842.1 | +36.6 | +1495.7 | +9.7 | 0 | 0 | yes | 2 / 47 / 3 |
| hsd_qr_tree | 271,086 | +203.4 | +69.9 | +1191.8 | +26.8 | 0 | 0 | not decided, stopped | 35 / 344 / 1,248 |

The proof of the new order tree had no answer after 1,248 s and was stopped,
where the tree before the merge took 178 s, so it is not proved. These rows
are read off the same reports as the first table.

`make gate` runs `test_reset_x` and `test_smoke` on the synthesized block
from unknown values (`doc/verification.rst`, Gate level). The full netlist
(3,190,734 cells, `make synth`) took over 16 GB in the simulator and was
stopped, so the run uses a build with two engines (`make gate-netlist`,
1,275,271 cells, which needs the top's `ENGINES` parameter). On it both
smoke tests pass (5,484 and 3,245 ns simulated in 1,591 and 744 s), and
`test_reset_x` fails as it does on the RTL (below). On the full netlist
`test_reset_x` ran in under 3 minutes and failed in the same way.


## Measured results

Figures from the runs named in the last column. The throughput, latency and
accuracy rows use the recommended settings of `doc/interface.rst`
(minimum-residual order, adaptive radius with one sphere per layer under
scheme 1, clip level 127 with 3 fraction bits, average budget 64, cap 512).
Throughput and latency use four back-to-back copies of a 52-PRB, two-symbol
allocation at 4 layers and 256-QAM with the sink always ready.

| figure | target | measured | run |
| --- | --- | --- | --- |
| sustained cycles per RE, group 4, 10 / 20 / 30 dB | at most 4.19 | 4.115 / 4.119 / 4.018 | `make measure HSD_FULL=1` |
| sustained cycles per RE, group 12, 10 / 20 / 30 dB | at most 4.19 | 4.098 / 4.107 / 3.702 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 4, 10 / 20 / 30 dB | reported | 4.696 / 4.546 / 5.354 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 12, 10 / 20 / 30 dB | reported | 4.546 / 4.628 / 4.588 | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 4, 10 / 20 / 30 dB | at most 2,248 cycles | 811 / 947 / 2,199 cycles | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 12, 10 / 20 / 30 dB | at most 2,248 cycles | 973 / 984 / 2,187 cycles | `make measure HSD_FULL=1` |
| hard decisions off the exhaustive ML point, unlimited, radius none (4 layers 16-QAM, 2 layers 64- and 256-QAM, 480 REs each) | 0 | 0 / 0 / 0 | `make measure HSD_FULL=1` |
| LLRs within one LSB of floating-point max-log, same runs | at least 99% | 100% / 100% / 100% | `make measure HSD_FULL=1` |
| raw BER, 4 layers, 64-QAM, 20 dB, budget 64, 2,016 REs, against unlimited search | at most 1.15 x unlimited | 1.385e-2 against 7.957e-3 (1.74 x), missed | `make measure HSD_FULL=1` |
| QR rate, 4 layers, every order mode | one group per 16 cycles | one group per 16 cycles | `make unit-qr` |
| QR latency from the pilot beat, natural and sorted / minimum residual | as stated in `doc/architecture.rst` | 64 / 97 cycles | `make unit-qr` |
| rotation latency and rate | 16 cycles, one RE per 2 cycles | 16 cycles, one RE per 2 cycles | `make unit-rotate` |
| each of alloc control, ingest, rotation, R store, dispatcher, LLR unit, reorder buffer and egress alone, 2.604 ns | slack at least 130 ps | +18 to +1,157 ps, below 130 ps for rotation, dispatcher, LLR unit and egress; at least +133 ps with `SYNTH_AIM=0.95` | `make synth-unit UNIT=name` |
| one engine at the slow corner, 2.604 ns | slack at least 0, at most 16,000 flops | +37 ps, 137,738 cells, 15,669 flops | `make synth-unit UNIT=hsd_engine` |
| QR at the slow corner, 2.604 ns | slack at least 0 | +24 ps, 823,256 cells, 118,466 flops | `make synth-unit UNIT=hsd_qr` |
| whole block at the slow corner, 2.604 ns | slack at least 0 | -7 ps, 3,190,734 cells, 400,040 flops, 600,297 um2, missed | `make synth` |
| every unit laid out at WC and BC, 2.604 ns | no negative setup or hold slack, no DRC violation, every net routed | 15 of 15 met, on the RTL before the latest engine, QR, ingest and egress changes (Layout) | `make pnr-NAME` |
| routed units proved equal to the RTL | every unit | 15 of 15 on that RTL; the new order tree undecided | `make pnr-NAME` |
| synthesized block passes a top-level test | passes | smoke passes on a build with two engines | `make gate` |
| control outputs known after reset from X | every control output | both `tlast` unknown, missed | `make gate`, `make rtl-reset_x` |
| line and branch coverage of the RTL | at least 90% | 97.7% lines, 97.3% branches | `make coverage` |

Before the search gained tightened pruning, skipping and the adaptive
radius, one engine synthesized to 191,884 cells and 33,296 flops with +75 ps
(`make synth-unit UNIT=hsd_engine`).

## Known issues

Each line is a missed target, a feature not built yet or a weakness found by
a probe, with its reason.

- Budgeted accuracy is missed: raw BER 1.385e-2 against 7.957e-3 for
  unlimited search (1.74 x, target 1.15 x) at 4 layers, 64-QAM, 20 dB and
  budget 64 with the recommended settings (`make measure HSD_FULL=1`). This
  is the best of two designs: plain depth-first search gave 4.2 x, and
  tightened pruning, skipping, the adaptive radius and minimum-residual
  order bring it to 1.74 x. The reduced run in `make test` (384 REs, listed
  in `dv/known_failures.txt`) logs why: the unlimited search takes 77 nodes
  per RE on average (median 41) and reaches its final ML point within 64
  nodes on 93.8% of the REs, and the budgeted hard decisions differ on 15
  REs. The pool tops up every context that runs short, whether it still
  lacks its ML point or only refines counter distances, so the average of 64
  runs out before the last REs reach their ML point.
- At 30 dB the worst RE latency comes within 49 cycles of the bound
  (2,199 cycles against 2,248 at group 4, `make measure HSD_FULL=1`). Most
  REs return unspent nodes to the pool, a few hard REs draw it up to their
  cap of 512 nodes, and every RE behind them waits in the reorder buffer
  (mean 1,067 cycles against 161 at 10 dB, `make measure HSD_FULL=1
  HSD_MEASURE_WAITS=1`). The finish-by time keeps the bound.
- Four units leave less than 130 ps in their own synthesis run at the
  default aim (rotation +18, LLR unit +21, dispatcher +52, egress +57 ps,
  `make synth-unit UNIT=name`), because synthesis spends spare time on
  area. With `SYNTH_AIM=0.95` each keeps at least +133 ps.
- Minimum-residual order, which the recommended settings use, needs more
  nodes than sorted QR on the model's 4-layer, 64-QAM, 20 dB channels (mean
  852 against 677 per RE unlimited with fixed clipping, `make model-test`,
  `test_order.test_node_count_by_order`). The order is scored on the group's
  pilot only, so the other REs of a group do not get an order fitted to
  their own received vector.
- The whole block misses 384 MHz at the slow corner by 7 ps in synthesis
  (`make synth`), on a product of the root of QR's order tree
  (`u_qr.u_tree.u_root.row_r` to `vprod_q`). This is the third attempt: an
  earlier revision missed by 2 ps in the order tree, and the RTL fixes of
  the engine's bound path and of the tree's forward substitution moved the
  worst path without clearing it. Synthesis at high effort missed by 102 and
  166 ps. Each unit alone meets (engine +37 ps, QR +24 ps), and synthesis
  spends spare slack on area, so every unit's margin in the block stays
  small.
- QR holds about 118,000 flops, three times its size before minimum-residual
  order, mostly the delay lines and buffers of the order search. They are
  not in RAMs yet.
- Exact ML can miss on near-ties. R and yh are rounded to integers, and the
  model's campaigns found about 2 REs in 15,000 at 10 dB whose two best points
  differ by less than that rounding. The exactness runs of `make measure` met
  the target.
- With the adaptive radius and one sphere over all bits, every new ML point
  sets the sphere itself, so RADIUS 2 and 3 give the same results.
- The block is not laid out whole. `make pnr` lays out every unit on its
  own, and QR as its rows, selection and order tree. QR's
  own logic around them is not laid out alone.
- Row 3 of QR misses 2.604 ns in its own synthesis by 6 ps, from the input
  `bank_v_re` to `g_update.v_upd_re_q` with a fifth of the period left to the
  neighbour on the port (`make pnr-hsd_qr_row.3`).Laid out from that netlist it meets
  both corners, with +28.9 ps of setup slack at WC.
- `m_axis_llr_tlast` and `m_axis_stat_tlast` are unknown after a reset from
  unknown values until the first beat, because egress holds them in registers
  without reset. `test_reset_from_x` fails for this on the RTL
  (`make rtl-reset_x`) and on the synthesized netlist (`make gate`), and is
  listed in `dv/known_failures.txt`.
- The gate-level smoke test runs on a build with two engines, because the
  full netlist does not fit in the memory of one machine in the simulator.
- The routed netlists are proved equal to the RTL with the registers free.
  A register-by-register proof of the routed allocation control ended
  without an answer.
- A loaded context spends L - 1 set-up turns and one completion turn that
  count no nodes, so an RE at grant 64 and 4 layers takes 65 turns of the 67
  that line rate leaves.
- The engine testbench checks the node count of an RE cut at its finish-by
  time only through the state the model replays from it, and a count one too
  low was caught in only one of four trials.
- The leaf state of a context, about 1,300 bits, moves with the context
  through the engine's stages every cycle, so it switches more than state
  held under an enable would.
- The formal pool proof lets POOL_MAX range down to 64, below the register's
  lower limit of 512, and allows caps above the ceiling. Simulation covers
  the register's own range.
- The mutant draw maps the dispatcher, R store, reorder buffer and egress to
  top-level tests, although each now has a unit testbench.
