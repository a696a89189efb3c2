Soft input: look-ahead study
============================

In soft-input mode the detector searches the same tree with a metric that
adds the a priori cost of every decided bit to the Euclidean partial
distance. The bit-true model in ``dv/model`` now has this mode beside the
hard one, and we used it to choose how the look-ahead metric of the second
reference document (Digital Communication Receiver Algorithms and
Architectures for Reduced Complexity and High Throughput) should enter the
search. The RTL has no soft input yet, and nothing in this note is part of
the block's specification.

Soft search in the model
------------------------

The model follows the plan's metric and keeps every hard rule that the plan
does not change:

* The cost of a bit is ``a_b``, its ``|L_A|`` in metric units, when the bit
  differs from the sign of ``L_A`` (bit 1 for a negative ``L_A``) and 0
  otherwise. A PAM level of one dimension costs the sum over that
  dimension's bits, and a symbol costs its I level plus its Q level.
* A node's metric is its parent's metric plus ``A(t) + B(u)`` plus the
  symbol's cost. All terms are non-negative, so one saturation at DMAX on
  the sum gives the same value as saturating every partial sum.
* Columns, rows and selection ties still follow the Euclidean increment.
  A column is cleared when ``A + B + c_I(column) + min c_Q(rows left)`` fails
  its tests, and a row when ``A + B + c_Q(row) + min c_I(columns still
  holding it)`` fails. We call this the tight bound. The Euclidean part alone
  is also a valid bound and is studied as the Euclidean bound. A pending
  node is tested on its full metric and skipped alone.
* The leaf is not the slice. For each dimension of level 0 the leaf
  processor forms ``A(t) + c(t)`` for every PAM level, takes the smallest
  (ties to the earlier level in zigzag order, so that with zero costs the
  leaf is the slice), and takes each counter-symbol as the minimum over the
  flipped half plus the other dimension's full cost.
* In extrinsic mode a counter distance is clipped to ``D + RCLIP + a_b``
  when the ML bit agrees with the sign of ``L_A`` and to
  ``D + max(0, RCLIP - a_b)`` when it does not. The adaptive spheres use
  ``rho`` in place of RCLIP the same way. In a posteriori mode the clip is
  the hard one.
* ``L_D`` is formed unclipped from ``lam' - D`` by the hard LLR rule, and
  ``L_E = L_D - L_A`` is clipped to the clip level. A bit whose
  counter-hypothesis was never reached leaves the clip level with the ML
  sign.

With all a priori LLRs at zero the soft search reproduces the hard search
turn for turn, under every radius code and with a tail, so the soft mode
starts from the tested hard rules.

A priori input
--------------

The testbench draws consistent Gaussian a priori LLRs, ``L_A ~ N(+-s^2/2, s^2)``
with the sign of the sent bit and ``s = J^-1(I_A)``. They are rounded to
``F_A`` fraction bits and saturated at +-127. The cost in metric units is
rounded like the clip radius:

``a_b = (|L_A| nv_m 2^(nv_e + 2 sh) + 2^(15 + F_A)) >> (16 + F_A)``

The mutual information of LLRs is measured with the time-average estimator
``1 - E[log2(1 + exp(-x L))]``. Max-log extrinsic LLRs are not consistent, so
we also give the estimate from the joint histogram of bit and LLR.

Look-ahead metric
-----------------

For a path decided down to level k, the look-ahead metric adds the residual
of the unconstrained linear MMSE estimate of levels 0 to k-1, given their a
priori means and variances. We form it as one triangular system. The rows of
R are stacked with a prior row ``sqrt(g_k)`` per level, where
``g_k = sigma^2 2^(2 sh) / v_k``, and the right-hand side with
``sqrt(g_k) m_k``. A QR of that stack gives ``R~`` and ``y~``. The partial
distance of ``y~ - R~ s`` down to level k is then the Euclidean distance of
the decided levels plus the residual of the estimate of the others, plus the
Gaussian prior terms of the decided levels. We remove those terms and add the
exact costs in their place. The look-ahead descent picks, at every level and
for each dimension, the PAM level of smallest
``(e~ - r~ t)^2 - g_k (t - m_k)^2 + 2^16 c(t)``. At level 0 this is exactly
the leaf processor's choice.

We compared three estimators:

* variance: ``m_k`` and ``v_k`` from the RE's own a priori LLRs, so ``R~`` is
  new for every RE;
* mean: ``m_k`` from the a priori LLRs and ``v_k`` set to the symbol energy
  (42 for 64-QAM), so ``R~`` depends only on the group;
* greedy: no estimator, the descent on R and the full metric alone.

Each look-ahead leaf was used either as a seed (it starts as the ML point
with its distance, every counter distance unreached, and is replaced only on
a strictly smaller distance) or as the first descent (its path is the
initial stack, and its symbol is taken out of the later enumeration of its
level in place of the slice).

Results
-------

The accuracy runs use the 2,016 REs of the top-level accuracy measurement
(4 layers, 64-QAM, 20 dB), the recommended settings (ORDER 2, RADIUS 4, F 3,
CLIP 127, AVG 64, CAP 512), ``F_A = 3`` and a priori at 0.5 bits per bit. The
budget comes from the approximate schedule of the 64 contexts and the pool,
which the earlier budget studies used, and every RE is then replayed in the
bit-true model at the node count that the schedule gave it. The reference is
the unlimited soft search without look-ahead, which is exact. On the same
REs without a priori, the hard design ends at 1.166 x unlimited in this
schedule (``budget_study.py --designs A --skip-throughput``), against 1.13 x
measured on the RTL, so the schedule is slightly pessimistic.

Each BER ratio below is the budgeted a posteriori bit errors over those of
unlimited search. The draws use ``--seed`` 1 to 8, and seed 1 is the draw of
the top-level measurement. The unlimited search has 368 bit errors in the
eight draws together, so one RE that differs moves a draw's ratio by about
0.05 to 0.1.

================ ======================================== ====== ====== ===== ===== =========
variant          BER ratio, seeds 1 to 8                  pooled REs    nodes nodes extrinsic
                                                                 differ mean  p99   MI
================ ======================================== ====== ====== ===== ===== =========
unlimited        1 on every draw                          1      0      109.8 680   0.9892
seed, variance   1.07 1.82 1.22 1.33 1.00 1.00 1.00 1.31  1.220  15     54.8  147   0.9881
seed, mean       1.07 1.86 1.51 1.42 1.00 1.00 1.00 1.19  1.264  19     55.0  151   0.9869
no seed          4.67 4.98 3.93 3.68 3.85 2.02 3.94 6.92  3.997  176    56.2  175   0.9429
path, variance   1.00 1.00 1.00 1.40 1.00 1.00 1.00 1.12  1.073  5      54.7  146   0.9899
path, mean       1.16 1.54 1.00 1.18 1.00 1.00 1.00 1.154 1.133  10     54.9  152   0.9884
================ ======================================== ====== ====== ===== ===== =========

The other estimators and the Euclidean bound were run on draws 1 to 4 only,
against 194 unlimited bit errors:

================= ======================== ====== ====== ===== ===== =========
variant           BER ratio, seeds 1 to 4  pooled REs    nodes nodes extrinsic
                                                  differ mean  p99   MI
================= ======================== ====== ====== ===== ===== =========
seed, greedy      2.67 2.02 1.22 1.95      1.974  35     55.9  164   0.9743
path, greedy      2.47 1.88 1.20 1.92      1.876  34     55.9  168   0.9749
no seed, Euclid   5.21 6.14 3.85 4.77      5.026  135    57.6  182   0.9231
path, mean, Eucl  1.44 1.98 1.39 1.52      1.593  25     56.7  164   0.9819
================= ======================== ====== ====== ===== ===== =========

Nodes, their 99th percentile and the extrinsic MI (time-average estimate) are
means over the draws. The histogram estimates are 0.001 to 0.05 higher and
rank the variants the same way. The a priori MI measured on the draws was
0.498 to 0.507. Over the eight draws the look-ahead leaf is the a posteriori
point on 89.8% of REs with variances, 88.7% with means and 87.0% greedy,
against 77.1% for the first-descent leaf.

With the a priori at zero the same scripts give 1.166 x, 51.6 nodes and 9
differing REs for the soft search on draw 1, exactly the hard design's
figures, which checks the schedule and the replay of the soft study
(``soft_study.py --mi 0 --variants none --skip-throughput``).

Engine turns per RE at 4 layers and 256-QAM (52 PRBs, two symbols,
``--seed 1``):

================= ===== ===== =====
variant           10 dB 20 dB 30 dB
================= ===== ===== =====
seed, variance    65.8  65.8  31.1
seed, mean        65.8  65.8  31.2
no seed           65.8  65.8  32.1
path, variance    65.8  65.8  31.0
path, mean        65.8  65.8  31.1
================= ===== ===== =====

The greedy and Euclidean-bound variants took 65.8 turns at 10 and 20 dB and
31.4 to 32.7 at 30 dB. At 10 and 20 dB every variant spends its whole budget
and the pool, so the turns are set by the budget and stay below the 67 that sixteen engines give.
No RE was cut. The schedule's cycles per RE for one allocation, fill and
drain included, were 4.39 to 4.59 for every variant, and the steady-state
figure of the requirements needs the RTL testbench.

Commands, from ``dv/model``:

* ``python soft_study.py --seed 1`` (accuracy and turns, 485 s with two
  workers);
* ``python soft_study.py --seed N --skip-throughput`` for N = 2, 3, 4;
* ``python soft_study.py --seed N --skip-throughput --variants seed-var
  seed-mean none path path-mean`` for N = 5 to 8;
* ``python soft_study.py --reduced`` (4 and 2 PRBs, about 10 s).

Choice
------

We recommend the look-ahead path as the first descent, with the estimator
that uses the RE's own variances. The reasons:

* Without a seed the budgeted soft search is 2.0 to 6.9 x unlimited. The
  first descent slices on the Euclidean center, and the search then spends
  its budget far from the a posteriori point.
* A seed fixes D early but leaves the search around the Euclidean path. It
  ends at 1.00 to 1.86 x and misses the 15% target on four of eight draws,
  with either estimator.
* The path variant searches around the look-ahead leaf. With variances it
  meets the target on seven of eight draws and is at 1.40 on the other
  (5 REs of 16,128 differ from unlimited). It needs no seed bits or seed
  distance on the load bus, and rotation computes one descent instead of two
  plus a seed metric.
* The means-only estimator costs far less (one filter per group) and is
  second, at 1.00 to 1.54 x with twice as many differing REs. It is the
  fallback if the per-RE Cholesky does not fit rotation.
* The greedy descent without estimator is far behind either estimator, so
  the MMSE residual is what carries the gain.
* The tight bound is worth keeping. The Euclidean bound adds about one node
  per RE and raises the pooled BER ratio of the means-only path from 1.23 to
  1.59 on draws 1 to 4.

No variant met the 15% target on every draw. The recommended variant meets
it on the measurement's own draw (seed 1) and pooled (1.07), and misses it on
seed 4 (1.40). The hard design measured 1.13 on the RTL with the same REs, so
the margin is small in both modes.

Hardware
--------

Rotation works at one RE every 2 cycles, and the figures below are per RE
at 4 layers. At that rate 10 complex products per RE need 20 real
multipliers, and rotation's ``W y`` today is 16 complex products per RE.

================ =========================== ================ ==================
variant          rotation adds per RE        divisions        load bus, context
================ =========================== ================ ==================
no seed          32 costs (8 x 12-bit        none             32 costs and 32
                 products and shifts)                         preferred bits
seed, mean       as no seed, plus means      none per RE, 4   as no seed, plus
                 (tanh table, 1 to 3         reciprocal       32 ML bits and a
                 products per dimension),    square roots per 32-bit distance
                 ``R^H yh + g m`` and a      group in QR
                 forward substitution (about
                 20 complex products), the
                 descent (2P candidates per
                 level) and a metric pass
                 along the seed path
seed, variance   as seed, mean, plus         4 reciprocals    as seed, mean
                 variances and a Cholesky of and 4 reciprocal
                 ``R^H R + diag(g_k)``       square roots per
                 (about 10 complex products) RE
path, variance   as seed, variance, without  as seed,         as no seed
                 the first descent and the   variance
                 seed metric pass, with the
                 Euclidean centers computed
                 along the chosen path
path, mean       as seed, mean, with the     as seed, mean    as no seed
                 same change
================ =========================== ================ ==================

All soft variants also need, outside rotation:

* in the engine, the symbol cost beside ``A + B`` in the node path, per-level
  cost tables built from the bit costs, a suffix minimum of the Q costs in
  zigzag order for the column bound and a masked minimum of the I costs for
  the row bound;
* in the leaf processor, ``A(t) + c(t)`` for every PAM level and a P-way
  minimum per dimension with the zigzag tie rule;
* in the LLR unit, ``L_D`` before the clip and the subtraction of ``L_A``
  aligned to F.

The path variants add an excluded symbol to each level of the initial stack.
A column minimum skips it with one compare, and a row minimum masks it in
its priority encoder. Levels that the engine creates itself are unchanged.
With variances, rotation runs the Cholesky, the forward substitution and the
descent in series, so its latency will exceed today's 16 cycles and must be
taken from the wait before dispatch. The costs can reach the range of RCLIP
(22 bits at 256-QAM and 10 dB in these draws), so the load bus may carry the
8-bit ``L_A`` and a per-RE scale in place of 32 wide costs, with the product
formed at load.

Arithmetic the specification must fix
--------------------------------------

* The a priori byte: ``F_A`` range, the meaning of -128, and the alignment
  of ``L_A`` to F when ``F_A`` differs from F (rounding of a right shift).
* ``a_b`` as above, its width and saturation, and the preferred bit for
  ``L_A = 0`` (0, at zero cost).
* The per-level cost tables and the tight bounds, including that the row
  bound takes the minimum over the columns that still hold the row.
* The leaf rule with full costs and its tie order.
* The extrinsic clip, ``D + RCLIP + a_b`` or ``D + max(0, RCLIP - a_b)``, and
  the same for every sphere, with the saturation at DMAX.
* The width of ``L_D``. Because ``|L_A|`` is at most 128 steps, ``|L_D|``
  can saturate at ``clip + 2^(F - F_A) 128`` without changing ``L_E``.
* The look-ahead descent in fixed point: the means (and variances) from the
  a priori bytes, ``g_k``, ``R~`` and ``y~``, the per-dimension choice and
  its ties. The model computes them in floating point, which is enough for
  this study but not for a bit-true node order.
* How the initial stack carries the path and how each level starts with the
  path symbol excluded.
* The radius with a look-ahead start. The model keeps the hard rule that the
  first leaf arms every sphere and sets no radius.
* For the means-only fallback, which noise variance the group's filter uses
  when it changes inside a group.

Checks
------

``python -m pytest -q test_soft_model.py`` (30 tests) covers the generator's
mutual information at 0.2, 0.5 and 0.8 within 0.01, the cost conversion
within half a unit, exhaustive max-log with zero a priori against the hard
model's max-log, max-log with a priori against a direct sum, the soft search
with zero a priori against the hard search turn for turn, unlimited soft
search against exhaustive enumeration of the integer metric with costs (D,
ML point and every counter distance, 250 REs of 4-layer 16-QAM and 2-layer
64- and 256-QAM, tight and Euclidean bounds), 99% of a posteriori LLRs
within one LSB of floating-point max-log with a priori (all were within one
LSB), the clip cases of the design review's first soft-input finding, the
sign rules and ``L_E = L_D - L_A``, and that a seed or a look-ahead first
descent leaves the unlimited answer unchanged.

Not covered: the look-ahead arithmetic in fixed point, a priori at other
mutual information, other modulations for accuracy, and the RTL schedule.
