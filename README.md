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
`make unit-NAME` and `make top-NAME`. The
tools behind each step and their versions are listed in `tools/README.rst`.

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
- Layout, equivalence of the netlists and the gate-level test from X are not
  built yet (there is no `make pnr`). The block is about 3.4 million cells.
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
