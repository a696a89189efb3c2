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
  roots and reciprocals, in natural or sorted-QR layer order, zero-diagonal
  detection, one 4-layer group every 16 cycles.
- Rotation with the first descent to the Babai point, the LLR scale and the
  fixed clip radius, one RE every 2 cycles.
- Sixteen engines of four contexts, each a four-stage node pipeline running
  depth-first Schnorr-Euchner search with a column state machine, single tree
  search with counter-symbol leaf updates, and pruning against clipped
  counter distances.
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

Figures from the runs named in the last column. The throughput and latency
rows use four back-to-back copies of a 52-PRB, two-symbol allocation at
4 layers, 256-QAM, average budget 64, cap 512, natural order, fixed clipping
at clip level 127 with 2 fraction bits, sink always ready.

| figure | target | measured | run |
| --- | --- | --- | --- |
| sustained cycles per RE, group 4, 10 / 20 / 30 dB | at most 4.19 | 4.062 / 4.062 / 4.010 | `make measure HSD_FULL=1` |
| sustained cycles per RE, group 12, 10 / 20 / 30 dB | at most 4.19 | 4.062 / 4.062 / 3.552 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 4, 10 / 20 / 30 dB | reported | 4.409 / 4.409 / 4.689 | `make measure HSD_FULL=1` |
| single-copy cycles per RE, group 12, 10 / 20 / 30 dB | reported | 4.378 / 4.378 / 4.128 | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512 | at most 2,248 cycles | 1,981 cycles | `make measure HSD_FULL=1` |
| hard decisions off the exhaustive ML point, unlimited, no clipping (4 layers 16-QAM, 2 layers 64- and 256-QAM, 480 REs each) | 0 | 0 / 0 / 0 | `make measure HSD_FULL=1` |
| LLRs within one LSB of floating-point max-log, same runs | at least 99% | 100% / 100% / 100% | `make measure HSD_FULL=1` |
| raw BER, 4 layers, 64-QAM, 20 dB, budget 64, 2,016 REs, against unlimited search | at most 1.15 x unlimited | 3.32e-2 against 7.96e-3 (4.2 x), missed | `make measure HSD_FULL=1` |
| QR latency, 4 layers | at most 64 cycles | 63 cycles | `make unit-qr` |
| rotation latency and rate | 16 cycles, one RE per 2 cycles | 16 cycles, one RE per 2 cycles | `make unit-rotate` |
| line and branch coverage of the RTL | at least 90% | 98.8% lines, 98.1% branches | `make coverage` |
| one engine at the slow corner, 2.604 ns | slack at least 0 | +75 ps, 191,884 cells | `make synth-unit UNIT=hsd_engine` |
| whole block at the slow corner, 2.604 ns | slack at least 0 | -2 ps, 3,545,020 cells, 588,712 flops, 514,061 um2 | `make synth` |

## Known issues

Each line is a missed target, a feature not built yet or a weakness found by
a probe, with its reason.

- Budgeted accuracy is missed: raw BER 3.32e-2 against 7.96e-3 for unlimited search
  (target 1.15 x) at 4 layers, 64-QAM, 20 dB, budget 64, natural order and
  clip level 127. Unlimited search needs several hundred nodes per RE in this
  setting, and the node savings of tightened pruning, skipping, adaptive
  radius and minimum-residual ordering are not built yet.
- The whole block misses 384 MHz at the slow corner by 2 ps in synthesis
  (`make synth`, best of two attempts on the engine and two on QR), on the
  QR reciprocal correction (`u_diag.delta_q3` to `corr_q4`). One engine alone
  meets with 75 ps. Synthesis spends spare slack on area, so the margins of
  every unit stay small.
- Not built yet: tightened pruning, column and row skipping, adaptive radius
  scaling (radius modes above 1 are refused at push), minimum-residual
  ordering (ORDER 2 is refused at push).
- Exact ML can miss on near-ties. R and yh are rounded to integers, and the
  model's campaigns found about 2 REs in 15,000 at 10 dB whose two best points
  differ by less than that rounding. The exactness runs of `make measure` met
  the target.
- Layout, equivalence of the netlists and the gate-level test from X are not
  built yet (there is no `make pnr`). The block is about 3.5 million cells.
- Each engine holds about 33,000 flops, three times the plan's estimate,
  mostly the per-level distance tables of the enumeration.
- After each load a context spends L - 1 setup turns, which are not counted
  as nodes, before its first leaf, so it loses up to three turns per RE
  instead of one.
- `hsd_engine.sv` and `hsd_qr.sv` are longer than the 600-line guide and
  are not split yet.
