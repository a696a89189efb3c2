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
  and an optional per-RE status stream of 128 bits with the RE's hard bits.
- Soft input per allocation: a priori LLRs on a second AXI4-Stream port
  (`s_axis_apr`) with its own match, skip, close and beat-index checks and
  a 64-RE window, staged in ingest and joined to each RE. The search adds
  an a priori cost per decided bit, keeps lower bounds for every column
  and row it skips, and picks the leaf and its counter-symbols on the full
  metric. The LLR unit forms the unclipped a posteriori LLR and sends it or
  the extrinsic LLR, with the clip radius moved by each bit's cost. Ingest
  stamps REs on a time base of its own that also stops while the decoder is
  late, so REs queued behind are not cut for its delay. The look-ahead
  metric is not in the block (Known issues).

The interface is specified in `doc/interface.rst`, the arithmetic in
`doc/algorithm.rst`, the units in `doc/architecture.rst`, the review of the
plan in `doc/design_review.rst` and the verification in
`doc/verification.rst` and `doc/test_plan.rst`. `doc/soft_input_study.rst`
is the model study behind soft input, with the integer look-ahead descent
that the block does not have yet.

## Release

Release 1.0 is the block without soft input. Every feature of its
specification was in, no known issue was data corruption or a hang, and
every check of the requirements ran: lint, elaboration, the tests, formal
proofs, coverage, mutants, the measured figures, synthesis of the full
block, layout unit by unit with the proofs of the routed netlists, and the
gate-level tests. Since then finished REs reach the LLR unit oldest first,
and soft input has been added.

Soft input is not part of a release yet. The look-ahead metric is not
built, the soft budgeted-accuracy target is missed, and the full-size
measurement, the synthesis of the whole block, the layout and the
gate-level runs were not repeated on the RTL with soft input. The runs of
the figures below are named with each of them, and the known issues are
listed at the end.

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
256-QAM with the sink always ready. The soft-input rows ran in `make test` on
the RTL with soft input, at the reduced sizes they name, and were not run at
full size. Every other row was measured on the RTL before soft input was
added, which leaves hard allocations unchanged bit for bit (the hard tests of
`make test` pass on the new RTL). Of those, `make measure HSD_FULL=1` and
`make top-soak HSD_FULL=1 SEED=7` ran on RTL that differs only in QR's
padding of the slot numbers that QR never reaches from reset, and the unit
synthesis table below gives its own runs. The coverage and mutant figures
come from the `.ci/run` of this RTL.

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
| soft input, sustained cycles per RE, a priori at 0.5 bits per bit, group 4, 10 / 20 / 30 dB | at most 4.19 | 4.125 / 4.137 / 4.000 at 12 of 52 PRBs | `make test` (`test_reduced_soft_throughput`) |
| soft input, sustained cycles per RE, group 12, 10 / 20 / 30 dB | at most 4.19 | 4.184 / 4.170 / 3.615 at 12 of 52 PRBs | `make test` (`test_reduced_soft_throughput`) |
| soft input, worst RE latency from the later of its last beats, cap 512, group 4 / 12 | at most 2,248 cycles | 1,705 / 1,526 cycles at 12 of 52 PRBs | `make test` (`test_reduced_soft_latency`) |
| soft input, hard decisions off the exhaustive a posteriori point of the quantized inputs and costs, unlimited, radius none (4 layers 16-QAM, 2 layers 64- and 256-QAM, 48 REs each) | 0 | 0 / 0 / 0 | `make test` (`test_reduced_soft_exactness`) |
| soft input, a posteriori LLRs within one LSB of floating-point max-log with a priori, same runs | at least 99% | 100% / 100% / 100% | `make test` (`test_reduced_soft_exactness`) |
| soft input, a posteriori raw BER, 4 layers, 64-QAM, 20 dB, budget 64, against unlimited search | at most 1.15 x unlimited | 2.821e-3 against 8.681e-4 (3.25 x) over 384 REs, missed; extrinsic MI 0.9666 budgeted, 0.9896 unlimited | `make test` (`test_reduced_soft_ber`, a known failure) |
| QR rate, 4 layers, every order mode | one group per 16 cycles | one group per 16 cycles | `make unit-qr` |
| QR latency from the pilot beat, natural and sorted / minimum residual | as stated in `doc/architecture.rst` | 64 / 97 cycles | `make unit-qr` |
| rotation latency and rate | 16 cycles, one RE per 2 cycles | 16 cycles, one RE per 2 cycles | `make unit-rotate` |
| every unit alone at the slow corner, 2.604 ns (table below) | slack at least 130 ps | +137 to +1,152 ps | `make synth-unit UNIT=name` |
| whole block at the slow corner, 2.604 ns | slack at least 0 | +78 ps at high effort, 3,415,481 cells, 440,177 flops, 643,543 um2 | `make synth` |
| every unit laid out at WC and BC, 2.604 ns | no negative setup or hold slack, no DRC violation, every net routed | the nine units other than QR and QR's six parts met, worst setup +75.9 ps, worst hold +12.7 ps (Layout); QR whole met too | `make pnr`, `make pnr-NAME`, `make pnr-hsd_qr` |
| routed units proved equal to their RTL | every unit | all 15 proved, and QR whole under the same key (Layout) | `make pnr`, `make pnr-NAME`, `make pnr-hsd_qr` |
| synthesized block passes a top-level test | passes | both smoke tests pass on a build with two engines | `make gate` |
| control outputs known after reset from unknown values | every control output | known on the two-engine netlist and on the RTL | `make gate`, `make rtl-reset_x` |
| line and branch coverage of the RTL, every cover point hit | at least 90% | 99.2% lines, 98.8% branches, every cover point hit | `make coverage` |
| mutants killed, proved equivalent or waived | every one of the table, at most two waived | 63 killed, 2 equivalent, 2 waived of 67 (M30 and M54 left the table when their lines went; M82, drawn in place of M54, was run alone) | `make mutants` |

Before the budget rule gained its tail, the same BER run gave 1.385e-2
(1.74 x), and before tightened pruning, skipping, the adaptive radius and
minimum-residual order it gave 4.2 x.

### Synthesis of each unit

Every unit synthesized on its own at the ASAP7 slow corner, 2.604 ns, built
for 95% of the period (`make synth-unit UNIT=name`, cells include the
memory macros).

| unit | cells | flops | area um2 | slack | worst path |
| --- | --- | --- | --- | --- | --- |
| `hsd_alloc_ctrl` | 11,204 | 3,004 | 1,665 | +291 ps | `re_valid_q1` to `nodes_total_q` |
| `hsd_ingest` | 22,065 | 4,919 | 5,245 | +157 ps | `open_bytes_q` to `s_axis_apr_tready` |
| `hsd_qr` | 736,618 | 92,117 | 110,890 | +153 ps | `u_select.best_rec_q` to `u_select.u_wchain.hm_re_q` |
| `hsd_rotate` | 202,918 | 33,078 | 29,258 | +154 ps | the product of W and y |
| `hsd_rstore` | 423 | 17 | 1,414 | +1,073 ps | `qr_rstore_entry` to `rstore_qr_ready` (ports) |
| `hsd_dispatch` | 16,245 | 4,578 | see note | +138 ps | see note |
| `hsd_engine` | 389,718 | 25,742 | 64,123 | +173 ps | into the leaf's counter registers |
| `hsd_llr` | 73,874 | 6,744 | see note | +155 ps | `hold_phase_q0` to `lane_delta_q1` |
| `hsd_rob` | 2,519 | 523 | see note | +978 ps | see note |
| `hsd_rob_apr` | 298 | 3 | see note | +848 ps | see note |
| `hsd_egress` | 15,532 | 3,889 | see note | +167 ps | see note |
| whole block, high effort | 3,415,481 | 440,177 | 643,543 | +78 ps | `u_qr.stall_q` to `u_qr.u_select.u_wchain.z_im_q` |

The rows of allocation control, ingest, rotation, the dispatcher, the engine,
the LLR unit, the reorder buffer, its a priori RAM and egress are from the
runs of these units with soft input, each on its own branch before the
units were joined; "see note" marks a figure that the run's summary did not
give. The dispatcher and ingest changed once more after their runs (the cap
broadcast by sequence number and the set-up turns of the trim), and were
not synthesized again. QR and the R store did not change. The whole block
was not synthesized with soft input; its row is from the RTL before it. The
whole block is built with high effort (`make synth`), the units with the
default effort. Built for the full period, where synthesis spends spare
slack on area, and before the leaf state was held in place and QR's delay
lines moved into register files, one engine took 137,738 cells, 15,669
flops and +37 ps, and QR took 823,256 cells, 118,466 flops and +24 ps.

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
- The look-ahead metric of the second reference document is not in the
  block. Its integer arithmetic is fixed in `doc/soft_input_study.rst` and
  modelled in `dv/model/hsd_lookahead.py`, and rotation was built with it,
  but it took 79 more stages and ten times rotation's area, which breaks
  the throughput and latency targets (study note, Why the block does not
  have it yet). Soft REs take the first descent of a hard RE, so the soft
  budgeted-accuracy target is missed: 3.25 x unlimited search over 384 REs
  (`test_reduced_soft_ber`, `make test`), against 1.07 x pooled for the
  look-ahead in the model study. The rotation test
  `soft_lookahead_descent` (`make unit-rotate`) checks the look-ahead path
  and fails. Both are listed in `dv/known_failures.txt`.
- The soft-input targets were measured only at the reduced sizes of `make
  test`. `make measure HSD_FULL=1`, `make synth`, `make pnr` and `make gate`
  were not run on the RTL with soft input.
- One engine now holds 25,742 flops and 389,718 cells in its own synthesis,
  twice its area before soft input, most of it in the row bounds' masked
  minima and the leaf's half minima over the full cost of every level.
  Rotation holds 33,078 flops, twice as many as before, for the 32 costs of
  each RE in its pipeline.
- `test_decoder_stall` (`make top-soft`, listed in `dv/known_failures.txt`)
  fails its check that no RE is cut. After a decoder stall of 1,000 cycles
  every RE behind it leaves within its bound (worst 401 cycles against 456),
  but nine hard REs that were released together after the stall end at
  their finish-by time 1 or 2 nodes short of a trimmed grant, because the
  trim at dispatch does not count the set-up turns of a loaded context
  (the weakness of the trim listed above). Counting them trims more 4-layer
  REs below their average budget and broke `test_budget_modes`, so it was
  not taken.
- A soft RE with two or more layers spends L set-up turns instead of L - 1,
  because the engine also sets up level 1 before the first leaf. The
  dispatcher's trim and the engine's top-up reach count it.
- The formal proof of the engine's bound unit holds the unit's soft inputs
  off, so it covers hard REs only. With them free the solver had not
  decided the base case after five minutes (`make formal`). No formal task
  covers the a priori stream or the a priori RAM.
- The engine's extrinsic spheres treat a sphere radius of exactly DMAX as no
  radius, which only a first leaf at DMAX can give.
