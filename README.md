# Himalaya-SD

Himalaya-SD is a soft-output MIMO sphere detector for a 5G NR handset modem.
It takes four receive antennas and one to four layers, QPSK to 256-QAM, and
produces an 8-bit max-log LLR for every coded bit. An allocation can also
take a priori LLRs from the channel decoder and return extrinsic or a
posteriori LLRs, for iterative detection and decoding. It is sized for one full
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
             +-+--+---+              +-+--+-+               +-+--+-----+
               |  |        H, G, order |  | R         paths   ^ ^  | yh, first descent, scale
               |  |   +------------+   |  |                   | |  |
               |  +-->| look-ahead |<--+  |                   | |  |
               |      +-----+------+      |                   | |  |
               |            +-------------|-------------------|-+  |
               |  y, noise variance       |                   |    v
               +--------------------------|-------------------+
                                     +----v----+   R   +-----------------+
                                     | R store |------>|   dispatcher    |
                                     +---------+       |  + budget pool  |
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
  output-paced admission in which a group's first RE waits until QR has
  taken every group ahead, and a 512-slot reorder buffer. REs taken during
  an output stall are stamped two counts apart, and a budgeted RE waits at
  ingest while an unlimited allocation is still in the block, so every
  budgeted RE keeps its latency bound. An RE that has spent its own average
  budget goes on in its tail, where only nodes that can still improve its
  ML point pass, so the pool's top-ups go to REs whose hard decision can
  still change (status bit TAIL, counter TAIL_COUNT).
- Finished REs reach the LLR unit oldest first, by sequence number, from an
  all-against-all arbiter over the sixteen engines and the erasure path.
- LLR formation with rounding, one-step minimum and clip level, layer
  de-permutation and NR bit order, dense packing with a partial beat held at
  most 16 cycles from its first byte, and an optional per-RE status stream
  of 128 bits with the RE's hard bits.
- Soft input per allocation: a priori LLRs on a second AXI4-Stream port
  (`s_axis_apr`) with its own match, skip, close and beat-index checks and
  a 64-RE window, staged in ingest and joined to each RE. The search adds
  an a priori cost per decided bit and keeps lower bounds for every column
  and row it skips, and a soft RE's leaf is chosen on the full metric. The
  LLR unit forms the unclipped a posteriori LLR and sends it or the
  extrinsic LLR, with the clip radius moved by each bit's cost. Ingest
  stamps REs on a time base of its own that also stops while the decoder is
  late, so REs queued behind are not cut for its delay.
- Look-ahead unit for soft REs of two or more layers: the first descent
  above the leaf follows the look-ahead metric of the second reference
  document, the linear MMSE estimate of the undecided layers with each RE's
  own a priori means and variances. QR hands each soft group's channel and
  Gram matrix to one of eight records at the group's start and its order
  once fixed, ingest hands over each soft RE once it is settled, the unit
  forms the order-free part (intake, 14 cycles) before the order is known
  and a square-root-free LDL^H and the descent after it (chain, 22 cycles),
  one RE every 2 cycles, and rotation forms the centres and partial
  distances along the path. An RE whose grant ends at its first leaf sets
  up level 0 alone, and the dispatcher's trim counts the set-up turns an
  RE will take.

The interface is specified in `doc/interface.rst`, the arithmetic in
`doc/algorithm.rst`, the units in `doc/architecture.rst`, the review of the
plan in `doc/design_review.rst` and the verification in
`doc/verification.rst` and `doc/test_plan.rst`. `doc/soft_input_study.rst`
is the model study behind soft input and the look-ahead, with the
full-metric descent that the block does not have.

## Release

Release 1.0 is the block without soft input. Every feature of its
specification was in, no known issue was data corruption or a hang, and
every check of the requirements ran: lint, elaboration, the tests, formal
proofs, coverage, mutants, the measured figures, synthesis of the full
block, layout unit by unit with the proofs of the routed netlists, and the
gate-level tests. Since then finished REs reach the LLR unit oldest first,
and soft input has been added.

Since release 1.0 two of its targets have been measured as the requirements
state them and are missed (Known issues): throughput over one allocation
with nothing behind it, and the budgeted accuracy over many draws and every
group size, where release 1.0 read one draw at group size 4.

Soft input is not part of a release. The look-ahead unit is in the block
and every other target of soft input is met, but its budgeted-accuracy
target is missed, and the routed netlist of the look-ahead unit has not
been proved equal to its RTL (Known issues). Since release 1.0 ingest also
admits a group's first RE only after QR has taken every group ahead, and
keeps an allocation open when a drop after a misordered beat erases its
last RE. Egress counts its partial-beat hold from the beat's first byte, an
RE whose grant ends at its first leaf sets up level 0 alone, and the
dispatcher trims each grant a cycle ahead in its load register, counting
the set-up turns. The runs of the figures below are named with each of
them, and the known issues are listed at the end.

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
failure not listed in `dv/known_failures.txt`. `make top-NAME` runs one
top-level module against that list, and `make unit-NAME` runs one unit
testbench and does not read it. Other targets: `make
measure` (the requirements' figures, reduced sizes, or `HSD_FULL=1` for the
full sizes), `make formal`, `make coverage`, `make mutants`, `make synth`,
`make synth-unit UNIT=name`, `make pnr`, `make gate-netlist` and `make gate`
(both below). Every synthesis run builds for 95% of the period and reports
its slack against the full 2.604 ns, so a unit that meets keeps about
130 ps for the wires of its layout. The tools behind each step and their
versions are listed in `tools/README.rst`.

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

The block is about 7 million cells in synthesis, so it is laid out unit by
unit at full size, and the block as a whole is not laid out.

- Every unit of `rtl/hsd.f` but QR is laid out whole, and the a priori RAM
  (`hsd_rob_apr`) as a unit of its own. The engine is laid out once for its
  sixteen copies, with its register-file macros.
- QR is laid out as its four Cholesky rows, its order tree, its selection
  and its control (`hsd_qr_ctrl`, which holds the intake, the Gram products,
  the group context, the output and the step schedule), each with the
  parameters it has inside QR, and these seven parts stand for QR in the
  table. QR was laid out whole only on the RTL of release 1.0 (`make
  pnr-hsd_qr`), not on the final RTL.
- The memories map to the platform's fake macros and are placed with a 5 um
  halo.
- Both corners, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), are timed
  at 2.604 ns. The unit's neighbours take a fifth of the period on every
  port for the late check. For the early check an input changes no sooner
  than a fiftieth of the period after the edge, and an output must hold for
  a hundredth.
- Recovery and removal are cut until placement has buffered the reset, and
  a hook on the clock tree step times them from there on.
- The engine's timing repairs aim for 40 ps of setup slack, because its
  port-capturing registers carry long hold chains and detailed routing took
  about 40 ps more from them than global routing foresaw. The LLR unit's
  core utilization is set to 16%, so that its die has room for the pins of
  its 35,140 ports.
- The routed netlist of each unit is proved equal to its RTL with the
  registers free and the macros compared at their pins. Slot numbers past
  QR's last context, which arrive at the ports of QR's parts when these are
  laid out alone, read defined values in the RTL, because a read past the
  end of an array is unknown in the RTL and no netlist can equal every
  value of it.

The table is `pnr/report.py`'s, from one call of `make pnr PNR_JOBS=2
PNR_CORES=4` on the final RTL of every unit but ingest and QR's control,
and from `make pnr-hsd_ingest` and `make pnr-hsd_qr_ctrl PNR_CORES=4` on the
final RTL of these two. Every unit but the look-ahead unit met every figure
and was proved. The look-ahead unit met every timing,
routing and DRC figure, but the equivalence checker found no answer for
it, so `make pnr` fails (Known issues). Cells leave out taps and fillers
and count the macros, slack is the worst of every path group at 2.604 ns,
and times are wall seconds on 8 cores shared with other work.

| unit | cells | macros | area um2 | utilization | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | unrouted | equivalent | synthesis / layout / proof s | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hsd_lookahead | 481,450 | 24 | 68,422 | 49.5% | +233.2 | +3.6 | +1209.7 | +18.8 | 0 | 0 | no (exit 2) | 55 / 959 / 2740 | equivalence exit 2 |
| hsd_engine | 509,768 | 72 | 75,377 | 52.7% | +106.6 | +38.1 | +1202.0 | +14.3 | 0 | 0 | yes | 61 / 1719 / 399 | met |
| hsd_qr_select | 286,506 | 25 | 42,400 | 53.1% | +49.3 | +10.6 | +1157.6 | +21.1 | 0 | 0 | yes | 32 / 821 / 449 | met |
| hsd_qr_tree | 274,714 | 0 | 36,777 | 49.5% | +228.2 | +60.2 | +1226.4 | +22.0 | 0 | 0 | yes | 58 / 556 / 281 | met |
| hsd_rotate | 239,179 | 0 | 32,555 | 50.5% | +302.9 | +51.1 | +1176.4 | +17.0 | 0 | 0 | yes | 31 / 468 / 300 | met |
| hsd_qr_row.1 | 80,639 | 0 | 10,696 | 50.3% | +95.6 | +54.4 | +1146.4 | +26.6 | 0 | 0 | yes | 13 / 223 / 79 | met |
| hsd_qr_row.2 | 81,521 | 0 | 10,724 | 50.4% | +116.3 | +69.5 | +1160.0 | +31.7 | 0 | 0 | yes | 14 / 223 / 84 | met |
| hsd_qr_row.3 | 82,269 | 0 | 10,790 | 50.3% | +83.8 | +54.7 | +1142.6 | +26.0 | 0 | 0 | yes | 13 / 198 / 56 | met |
| hsd_qr_row.0 | 69,155 | 0 | 8,484 | 56.6% | +286.7 | +26.2 | +1178.4 | +23.9 | 0 | 0 | yes | 8 / 107 / 39 | met |
| hsd_qr_ctrl | 67,087 | 0 | 7,764 | 57.7% | +326.6 | +31.8 | +1305.2 | +24.7 | 0 | 0 | yes | 10 / 147 / 25 | met |
| hsd_llr | 139,346 | 0 | 15,648 | 24.7% | +345.9 | +74.4 | +1422.0 | +32.9 | 0 | 0 | yes | 12 / 200 / 25 | met |
| hsd_ingest | 32,075 | 9 | 6,186 | 53.0% | +236.3 | +60.5 | +967.3 | +16.3 | 0 | 0 | yes | 5 / 120 / 14 | met |
| hsd_dispatch | 30,386 | 0 | 3,570 | 69.1% | +278.2 | +34.5 | +947.6 | +25.2 | 0 | 0 | yes | 3 / 52 / 5 | met |
| hsd_egress | 18,843 | 0 | 2,574 | 52.4% | +1126.3 | +33.8 | +1354.8 | +25.4 | 0 | 0 | yes | 2 / 62 / 7 | met |
| hsd_alloc_ctrl | 13,696 | 0 | 1,888 | 51.4% | +745.2 | +59.9 | +1249.2 | +33.9 | 0 | 0 | yes | 1 / 40 / 3 | met |
| hsd_rob | 4,605 | 6 | 9,085 | 46.6% | +1257.2 | +30.0 | +1692.6 | +8.6 | 0 | 0 | yes | 1 / 31 / 1 | met |
| hsd_rstore | 2,751 | 6 | 1,654 | 51.8% | +1055.8 | +35.0 | +1318.8 | +12.7 | 0 | 0 | yes | 0 / 26 / 0 | met |
| hsd_rob_apr | 948 | 2 | 5,723 | 46.0% | +1548.8 | +44.3 | +1770.1 | +22.7 | 0 | 0 | yes | 0 / 26 / 1 | met |

`make gate-netlist` synthesizes the block for the gate-level tests, and
`make gate` runs `test_reset_x` and `test_smoke` on that netlist from
unknown values (`doc/verification.rst`, Gate level). The full netlist took
more than 16 GB in the simulator and was stopped, so the netlist is a build
with two engines, through the top's `ENGINES` parameter. On the final RTL
it has 2,186,559 cells. `test_reset_x`, which holds both input streams
low and checks both ready outputs, passed (`make gate-reset_x`), and so did
the three tests of `test_smoke`, the soft one with a priori bytes. Each
gate-level simulation takes about 14.5 GB, so they pass only with the
machine otherwise nearly idle.

## Measured results

Figures from the runs named in the last column, on the final RTL unless a
row says otherwise. The throughput, latency and accuracy rows use the
recommended settings of `doc/interface.rst` (minimum-residual order,
adaptive radius with one sphere per layer under scheme 1, clip level 127
with 3 fraction bits, average budget 64, cap 512, POOL_MAX at its reset
value of 1,024). Throughput and latency use four back-to-back copies of a
52-PRB, two-symbol allocation at 4 layers and 256-QAM with the sink always
ready, and with soft input its a priori LLRs drawn at a mutual information
of 0.5 bits per bit. `make measure HSD_FULL=1` ran as three simulations with
`COCOTB_TEST_FILTER` set to `test_throughput|test_latency$`, to
`test_soft_throughput|test_soft_latency` and to
`test_exactness|test_budgeted_ber|test_soft_exactness|test_soft_ber`, each
with its own `BUILD`, on the final RTL (in four simulations, the last two
filters split between `test_exactness|test_budgeted_ber` and
`test_soft_exactness|test_soft_ber`). Its hard figures equal those of the
RTL before soft input with the oldest-first arbiter to the last digit.
The runs with a `SEED` range were made on the final RTL, and the runs
without one on the RTL before ingest's mend for a drop that reaches the end
of an allocation, which changes nothing in a stream without errors. `make
test` checks the same targets at reduced sizes.

| figure | target | measured | run |
| --- | --- | --- | --- |
| sustained cycles per RE, group 4, 10 / 20 / 30 dB | at most 4.19 | 4.143 / 4.161 / 4.000 | `make measure HSD_FULL=1` |
| sustained cycles per RE, group 12, 10 / 20 / 30 dB | at most 4.19 | 4.100 / 4.154 / 3.699 | `make measure HSD_FULL=1` |
| sustained cycles per RE over seeds 1 to 8, group 4 / group 12, every SNR | at most 4.19 | 4.000 to 4.165 / 3.615 to 4.163 | `make measure HSD_FULL=1 SEED=1..8` (`test_throughput`) |
| one allocation with nothing behind it, first input beat to last LLR beat, cycles per RE over seeds 1 to 12, group 4 / group 12, every SNR | at most 4.19 | 4.405 to 5.344 / 3.854 to 4.978, missed on 70 of 72 points | `make measure HSD_FULL=1 SEED=1..12` (`test_throughput_one_allocation`) |
| worst RE latency from its last input beat, cap 512, group 4, 10 / 20 / 30 dB | at most 2,248 cycles | 850 / 987 / 1,937 cycles | `make measure HSD_FULL=1` |
| worst RE latency from its last input beat, cap 512, group 12, 10 / 20 / 30 dB | at most 2,248 cycles | 804 / 1,192 / 2,188 cycles | `make measure HSD_FULL=1` |
| every RE within 4 C + 200 cycles of its last input beat, random and directed traffic | no RE later | no RE later: the soak on seeds 1 to 3, the 18 cases of `make top-latency`, every soft RE of the soft modules of `make test` and the full-size soak at seed 7 (worst 2,210 cycles, each RE within the bound of its own cap), on the final RTL | `make test`, `make top-latency`, `make top-soak HSD_FULL=1 SEED=7` |
| hard decisions off the exhaustive ML point, unlimited, radius none (4 layers 16-QAM, 2 layers 64- and 256-QAM, 480 REs each) | 0 | 0 / 0 / 0 | `make measure HSD_FULL=1` |
| LLRs within one LSB of floating-point max-log, same runs | at least 99% | 100% / 100% / 100% | `make measure HSD_FULL=1` |
| raw BER, 4 layers, 64-QAM, 20 dB, budget 64, 2,016 REs, against unlimited search, seeds 1 to 20 at group 4 / 6 / 12 | at most 1.15 x unlimited on every draw | 1.00 to 1.51 x / 1.02 to 1.66 x / 1.11 to 1.63 x, 1.27 x pooled, missed on 39 of 60 draws | `make measure HSD_FULL=1 SEED=1..20` (`test_budgeted_ber`, `_group6`, `_group12`) |
| soft input, sustained cycles per RE, group 4, 10 / 20 / 30 dB | at most 4.19 | 4.125 / 4.126 / 4.000 | `make measure HSD_FULL=1` |
| soft input, sustained cycles per RE, group 12, 10 / 20 / 30 dB | at most 4.19 | 4.125 / 4.125 / 3.119 | `make measure HSD_FULL=1` |
| soft input, worst RE latency from the later of its last beats on the two streams, cap 512, group 4, 10 / 20 / 30 dB | at most 2,248 cycles | 581 / 684 / 2,189 cycles | `make measure HSD_FULL=1` |
| soft input, worst RE latency, same, group 12 | at most 2,248 cycles | 590 / 660 / 1,906 cycles | `make measure HSD_FULL=1` |
| soft input, hard decisions off the exhaustive a posteriori point of the quantized inputs and costs, unlimited, radius none, no clipping (4 layers 16-QAM, 2 layers 64- and 256-QAM, 480 REs each) | 0 | 0 / 0 / 0 | `make measure HSD_FULL=1` |
| soft input, a posteriori LLRs within one LSB of floating-point max-log with a priori, same runs | at least 99% | 100% / 100% / 100% | `make measure HSD_FULL=1` |
| soft input, a posteriori raw BER, 4 layers, 64-QAM, 20 dB, budget 64, 2,016 REs, against unlimited search, seeds 1 to 20 at group 4 / 6 / 12 | at most 1.15 x unlimited on every draw | 1.00 to 1.57 x / 1.00 to 2.61 x / 1.00 to 2.79 x, 1.35 x pooled, missed on 35 of 60 draws; extrinsic MI 0.972 to 0.993 budgeted, 0.988 to 0.993 unlimited | `make measure HSD_FULL=1 SEED=1..20` (`test_soft_ber`, `_group6`, `_group12`) |
| soft input, every RE within 4 C + 200 cycles at the smallest caps, cap = L at L = 2, 3 and 4, groups 4, 6 and 12, every order mode | no RE later | no RE later in the 27 cases | `make top-latency_soft` |
| QR rate, 4 layers, every order mode | one group per 16 cycles | one group per 16 cycles | `make unit-qr` |
| QR latency from the pilot beat, natural and sorted / minimum residual | as stated in `doc/architecture.rst` | 64 / 97 cycles | `make unit-qr` |
| rotation latency and rate | 16 cycles, one RE per 2 cycles | 16 cycles, one RE per 2 cycles | `make unit-rotate` |
| every unit alone at the slow corner, 2.604 ns (table below) | slack at least 130 ps | +136 to +1,073 ps | `make synth-unit UNIT=name` |
| whole block at the slow corner, 2.604 ns | slack at least 0 | +69 ps at high effort, 7,243,876 cells, 608,640 flops, 1,227,686 um2 | `make synth` |
| every unit laid out at WC and BC, 2.604 ns | no negative setup or hold slack, no DRC violation, every net routed | all 17 met, worst setup +49.3 ps, worst hold +3.6 ps (Layout) | `make pnr`, `make pnr-hsd_ingest` |
| routed units proved equal to their RTL | every unit | 16 of 17 proved; no answer for the look-ahead unit, missed (Layout) | `make pnr`, `make pnr-hsd_ingest` |
| synthesized block passes a top-level test | passes | all three smoke tests pass on a build with two engines, the soft one with a priori bytes, on the final RTL | `make gate-smoke` |
| control outputs known after reset from unknown values | every control output, both ready outputs low until the block has left reset | known on the two-engine netlist and on the RTL, on the final RTL | `make gate-reset_x`, `make rtl-reset_x` |
| line and branch coverage of the RTL, every cover point hit | at least 90% | 99.0% lines, 98.7% branches, all 105 cover points hit | `make coverage` |
| mutants killed, proved equivalent or waived | every one of the table, at most two waived | 83 killed, 2 equivalent (M53, M71), 2 waived (M31, M60) of 87 | `make mutants` |
| formal proofs and planted faults | every task passes, every planted fault caught | 14 tasks pass, 34 of 34 faults caught | `make formal` |
| CI on eight cores | within 30 minutes | 35 minutes 36 s, missed (`.ci/run`, fresh clone, empty `HOME`) | `.ci/run` |

The soft rows at reduced size in `make test` (12 of 52 PRBs, 48 REs per
exactness case, 384 REs for the BER) are checks of the same targets, and
`test_reduced_soft_ber` meets the BER target there (8.681e-4 against
8.681e-4), where the full run misses it.
Before the budget rule gained its tail, the hard BER run gave 1.385e-2
(1.74 x), and before tightened pruning, skipping, the adaptive radius and
minimum-residual order it gave 4.2 x.

### Synthesis of each unit

Every unit synthesized on its own at the ASAP7 slow corner, 2.604 ns, built
for 95% of the period (`make synth-unit UNIT=name`, cells include the
memory macros).

| unit | cells | flops | area um2 | slack | worst path |
| --- | --- | --- | --- | --- | --- |
| `hsd_alloc_ctrl` | 11,204 | 3,004 | 1,665 | +291 ps | `re_valid_q1` to `nodes_total_q` |
| `hsd_ingest` | 22,283 | 4,687 | 5,230 | +194 ps | `open_bytes_q` to `s_axis_apr_tready` |
| `hsd_qr` | 738,604 | 92,177 | 110,600 | +173 ps | `u_tree.g_sib[1].u_level2.g_cols.sq_q` to `u_tree.g_sib[1].u_level2.s_out` |
| `hsd_lookahead` | 412,370 | 52,959 | 62,086 | +156 ps | a delay register file's read to `u_chain.g_level[2].g_below.metric_i_q` |
| `hsd_rotate` | 202,175 | 32,565 | 29,073 | +180 ps | `y_q0` to `prod_q1`, the product of W and y |
| `hsd_rstore` | 423 | 17 | 1,414 | +1,073 ps | `qr_rstore_entry` to `rstore_qr_ready` (ports) |
| `hsd_dispatch` | 16,147 | 4,497 | 2,337 | +136 ps | `engine_dispatch_topup_req[1]` to `dispatch_engine_topup_nodes[2]` |
| `hsd_engine` | 389,317 | 25,747 | 64,110 | +166 ps | `qm2` to the leaf's counter registers |
| `hsd_llr` | 73,874 | 6,744 | see note | +155 ps | `hold_phase_q0` to `lane_delta_q1` |
| `hsd_rob` | 2,519 | 523 | see note | +978 ps | see note |
| `hsd_rob_apr` | 298 | 3 | see note | +848 ps | see note |
| `hsd_egress` | 15,040 | 3,888 | 2,222 | +150 ps | `stage_count_q[3]` to `stage_data_q[161]` |
| whole block, high effort | 7,243,876 | 608,640 | 1,227,686 | +69 ps | an engine's `u_topup.topup_req_q` to its output port `engine_dispatch_topup_req` |

The rows of ingest, QR, the look-ahead unit, rotation, the dispatcher and
the engine are from runs on the final RTL. The whole block's row is from
the RTL before ingest's last mend, a few gates of ingest's state machine.
The other rows are from earlier runs of units that have not changed since;
"see note" marks a figure that the run's summary did not give. The whole block took
16 minutes on a machine shared with other runs.
Its worst path ends at an output port of the engine, which synthesis builds
once and gives an estimated share of the period, and the next paths inside
an engine keep about +100 ps. The whole block is built with high effort
(`make synth`), the units with the default effort. Built for the full
period (`make synth-unit UNIT=name SYNTH_AIM=1`), where synthesis spends spare slack
on area, and before the leaf state was held in place and QR's delay lines
moved into register files, one engine took 137,738 cells, 15,669 flops and
+37 ps, and QR took 823,256 cells, 118,466 flops and +24 ps.

## Known issues

Each line is a missed target, a feature not built yet or a weakness found by
a probe, with its reason.

- The throughput target is missed as the requirements measure it, over one
  52-PRB, two-symbol allocation at 4 layers and 256-QAM with nothing before
  or behind it, from its first input beat to its last LLR beat with the
  sink always ready. Over seeds 1 to 12 at 10, 20 and 30 dB the block takes
  4.405 to 5.344 cycles per RE at group size 4 and 3.854 to 4.978 at group
  size 12, above 4.19 on 70 of the 72 points (`make measure HSD_FULL=1
  SEED=n`, `test_throughput_one_allocation`, a listed known failure). The
  sustained rate meets 4.19 on every draw run (4.000 to 4.165 at group 4
  and 3.615 to 4.163 at group 12, seeds 1 to 8), so the miss is the
  pipeline's fill and drain, several hundred cycles that one allocation
  cannot hide while the sixteen engines supply only about 4.1 cycles per
  RE of search.
- The budgeted-accuracy target is missed. Over seeds 1 to 20 at each group
  size (`make measure HSD_FULL=1 SEED=n`, `test_budgeted_ber`,
  `test_budgeted_ber_group6` and `test_budgeted_ber_group12`, listed known
  failures) the raw BER is 1.00 to 1.51 times that of unlimited search at
  group size 4, 1.02 to 1.66 at group 6 and 1.11 to 1.63 at group 12, 1.27
  pooled over the 60 draws, and 39 draws are above 1.15. Larger groups
  fare worse, because the REs of a group share a bad channel and need long
  tails at once while P + B <= POOL_MAX holds the pool at 1,024 nodes. A
  larger POOL_MAX or a smaller top-up did not help clearly in the model
  (`python topup_study.py` in `dv/model`).
- The soft budgeted-accuracy target is missed. With a priori LLRs at a
  mutual information of 0.5, the same runs (`test_soft_ber`,
  `test_soft_ber_group6` and `test_soft_ber_group12`, listed known failures)
  give an a posteriori BER of 1.00 to 1.57 times unlimited at group size 4,
  1.00 to 2.61 at group 6 and 1.00 to 2.79 at group 12, 1.35 pooled over the
  60 draws, and 35 draws are above 1.15 (extrinsic MI 0.972 to 0.993
  budgeted, 0.988 to 0.993 unlimited). A draw has only 28 to 73 unlimited
  bit errors, so the pooled figure is the steadier one. This is the best of
  three designs: the slice descent gave 4.87 times and a first descent on
  the full metric 1.80 times on seed 1 at group 4 (1.47 times with the
  look-ahead), and a look-ahead built inside rotation did not fit its rate
  and latency (study note). The model's approximate schedule of the engines
  and the pool puts the look-ahead at 1.07 times pooled over eight draws
  (`python soft_study.py` in `dv/model`), so the RTL's own distribution of
  nodes costs the rest, and it has not been traced to its REs. At reduced
  size `test_reduced_soft_ber` (`make test`) meets the target.
- The routed netlist of the look-ahead unit is not proved equal to its RTL,
  so `make pnr` fails on it although its layout meets every timing, routing
  and DRC figure. Under the key of `make pnr` the equivalence checker gave
  no answer after 2,740 s and found no relation between the registers of
  the two netlists, 10,668 of whose registers had no partner. With the
  reset named as well it gave no answer within 4,859 s. Synthesis turns
  6,350 register bits of the unit's small delay memories into constants,
  which is the likely reason, and the next attempt is to keep those
  registers in the unit's synthesis.
- At 30 dB the worst RE latency of `make measure HSD_FULL=1` comes within
  60 cycles of the bound (2,188 against 2,248 cycles at group 12, and 2,189
  with soft input at group 4). A few hard REs draw the pool up to their
  cap, and every RE behind them waits in the reorder buffer (architecture
  note, Latency at high SNR).
- REs at the smallest caps (C = A = L) reach their engine after their
  finish-by time, set up level 0 alone and take their first leaf after it.
  The architecture note bounds their path at 191 cycles, 13 inside the
  bound at cap 1, and a soft RE in minimum-residual order at 195, because
  its look-ahead path comes 4 cycles after rotation wants it. It does not
  bound the arbiter wait when allocations of different set-up turns meet
  there, nor rotation's backlog in a burst of group-12 groups, which the
  directed tests measure instead (architecture note, Rate and latency
  budget).
- The whole block meets 384 MHz in synthesis with +69 ps (`make synth`, at
  high effort), less than the 130 ps each unit keeps. Synthesis builds the
  engine once for its sixteen places and gives its output ports an
  estimated share of the period, so the worst path ends at an engine port
  (`engine_dispatch_topup_req`), and a path from an engine register through
  that port into the dispatcher is never timed whole. The next paths inside
  an engine keep about +100 ps. Before soft input the block kept +78 ps,
  and at the default effort it had missed by 26 ps (architecture note,
  Timing).
- One engine holds 25,747 flops and 389,317 cells in its own synthesis,
  above the 16,000 flops it was sized for and twice its area before soft
  input, most of it in the row bounds' masked minima and the leaf's half
  minima over the full cost of every level. The level lists are written
  from stage-4 registers, for the timing of the whole block, and each
  context's leaf state is held in place with two views of the next
  context's state. The platform has no clock-gate cell, so the held state
  still sees every clock edge, and the saving is in data switching only.
  Rotation holds 32,565 flops, twice as many as before soft input, for the
  32 costs of each RE in its pipeline.
- The look-ahead unit takes 412,370 cells, 52,959 flops and 62,086 um2 in
  its own synthesis (`make synth-unit UNIT=hsd_lookahead`), twice
  rotation's 202,175 cells and 29,073 um2. Its chain forms three LDL^H rows
  and the descent for every soft RE at one RE every 2 cycles, and its
  bundles wait for the order in 24 register-file tiles.
- A soft RE whose a priori bytes come after its group has left QR waits
  about 39 cycles for its look-ahead path, and rotation holds it and every
  RE behind it for about 34 of them. Their bounds count from that a priori
  beat, and the architecture note puts the RE at about 106 cycles of its
  4 C + 200.
- QR holds 92,117 flops. The order tree's Schur-complement buffers (about
  15,000 flops) stay in flops, because each is read at two or three short
  delays, where a register file would cost more area than it saves. The
  record buffer uses 16 of the 64 entries of each of its 13 register files.
- Minimum-residual order, which the recommended settings use, needs more
  nodes than sorted QR on the model's 4-layer, 64-QAM, 20 dB channels (mean
  852 against 677 per RE unlimited with fixed clipping, recorded by
  `test_order.test_node_count_by_order` of `make model-test` in its
  results file). The order is scored on the group's
  pilot only.
- Exact ML can miss on near-ties. R and yh are rounded to integers, so two
  points closer than that rounding can swap, as in
  `test_near_tie_within_metric_resolution` (`make model-test`), where
  sorted order misses the exhaustive ML point by 6e-5 sigma^2. The
  exactness runs of `make measure` met the target.
- With the adaptive radius and one sphere over all bits, every new ML point
  sets the sphere itself, so RADIUS 2 and 3 give the same results.
- A loaded hard RE spends L - 1 set-up turns (one at L = 1), a soft RE L,
  and one completion turn, which count no nodes, so an RE at grant 64 and 4
  layers takes 65 or 66 turns of the 67 that line rate leaves. Only an RE
  whose grant ends at its first leaf sets up level 0 alone.
- While the time base is stopped by an output stall, a searching context's
  reach grows by one every turn, so a top-up served during a stall can run
  past the reach after it, and the RE then ends cut with lent nodes unused
  (design review, Review of the completion order).
- Layout covers each unit, not the block, and the logic of `hsd_top`
  between the units is not laid out. QR's own logic around its six parts
  (input, Gram products, delay lines and output) was laid out only in the
  whole-unit run of `make pnr-hsd_qr` on the RTL of release 1.0, which is
  not part of `make pnr`. The flow stops before the GDS merge.
- The layout constraints give every input port a minimum delay that leaves
  out the clock-tree latency a neighbour's register would also see, so the
  router pads every port-capturing register with hold buffers (about 38,400
  in the engine's run of `make pnr-hsd_engine`, and the LLR unit nearly
  doubles its cells).
- The gate-level runs use a build with two engines, because the full netlist
  took more than 16 GB in the simulator. Even so each simulation of the
  two-engine netlist (2,186,559 cells) takes about 14.5 GB, and the machine
  stopped `test_reset_x` and `test_smoke.test_soft` for memory when they
  ran beside other work. Run alone, all four gate-level tests passed on the
  final RTL.
- CI took 35 minutes 36 s on eight cores, above the aim of half an hour,
  with the coverage step the longest at 1,147 s. Its steps used 194 minutes
  of processor time, so two idle cores need at least 97 minutes of the 120
  (`doc/verification.rst`, CI).
- The QR testbench's check of a group that leaves early was not shown on an
  RTL fault. Each fault that moved a group earlier also broke its data or
  delayed later groups, which other checks caught first (verification note,
  Unit testbenches).
- Coverage counts the second copy of the engine's bound unit, which its
  checker runs with the tail switch held off, together with the real one.
- Mutants M31 and M60 are waived, the most the table allows
  (`dv/mutants/waived.txt`).
- The scoreboard replays an RE that ended on its grant or was cut in the
  model at the design's own node count, so for such REs the node count and
  the ending are not checked against an independent figure (their LLRs and
  hard bits are).
