Soft input: look-ahead study
============================

In soft-input mode the detector searches the same tree with a metric that
adds the a priori cost of every decided bit to the Euclidean partial
distance. The bit-true model in ``dv/model`` has this mode beside the hard
one, and we used it to choose how the look-ahead metric of the second
reference document (Digital Communication Receiver Algorithms and
Architectures for Reduced Complexity and High Throughput) should enter the
search. The block has soft input with the slice descent of a hard RE and
the soft leaf, and the detection algorithm note now specifies the
look-ahead path of the section "Look-ahead on the Gram matrix" below as
the first descent of a soft RE (its sections Soft input and Look-ahead).
Nothing else in this note is part of the block's specification.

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
against 77.1% for the leaf of the slice descent, which is the first descent
of a hard RE with the soft leaf.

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
  slice descent slices on the Euclidean center, and the search then spends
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

``python -m pytest -q test_soft_model.py`` (32 tests) covers the generator's
mutual information at 0.2, 0.5 and 0.8 within 0.01, the cost conversion
within half a unit, exhaustive max-log with zero a priori against the hard
model's max-log, max-log with a priori against a direct sum, the soft search
with zero a priori against the hard search turn for turn, unlimited soft
search against exhaustive enumeration of the integer metric with costs (D,
ML point and every counter distance, 250 REs of 4-layer 16-QAM and 2-layer
64- and 256-QAM, tight and Euclidean bounds), 99% of a posteriori LLRs
within one LSB of floating-point max-log with a priori (all were within one
LSB), the clip cases of the design review's first soft-input finding, the
sign rules and ``L_E = L_D - L_A``, that a seed or a look-ahead first
descent leaves the unlimited answer unchanged, and that every level of the
full-metric descent is the brute-force minimum of its metric with the
zigzag tie order and, with zero costs, the slice.

Not covered: a priori at other mutual information, other modulations for
accuracy, and the RTL schedule.

Look-ahead arithmetic in integers
---------------------------------

We fixed the arithmetic of the recommended variant in integers, so that
rotation could compute it. The first descent of a soft RE would then be greedy, one level at a time from the
root, but each level is chosen on the look-ahead metric. For a path decided
down to level k this metric is the partial distance with costs plus the
residual of the unconstrained linear MMSE estimate of levels 0 to k-1,
given their a priori means and variances. Rotation computes it per RE from
R, ``yh``, the noise variance and the RE's a priori bytes, all in integers
as below. Complex products and sums are exact unless a rounding or
saturation is named, and every bit is indexed by level.

Bit moments
   For bit b with byte ``L_A`` (-128 read as -127) the table index is
   ``x = min(127, |L_A| 2^(3 - FA))``, in eighths of a natural LLR unit.
   Two tables of 128 entries, evaluated once with rounding half up, give

   * ``TANH[x] = round(2^16 tanh(x / 16))``, 65,536 from ``x = 100`` on;
   * ``SECH2[x] = round(2^16 / cosh^2(x / 16))``, 0 from ``x = 106`` on.

   ``tau_b = TANH[x]`` when ``L_A >= 0`` and ``-TANH[x]`` otherwise
   (18-bit signed), and ``rho_b = SECH2[x]`` (17-bit unsigned). They stand
   for the mean of ``1 - 2 b`` and for ``1 - tau_b^2``. The second is read
   from its own table because ``1 - tau^2`` would cancel to nothing for a
   near-certain bit.

Dimension moments
   One dimension of a level has ``h = Qm/2`` bits, b0, b2, ... in-phase and
   b1, b3, ... in quadrature, and ``x_i = 1 - 2 b_i`` for its i-th bit. The
   NR Gray labels of the detection algorithm note (Constellation) are exactly
   ``a = x_0 M_1`` with ``M_i = 2^(h-i) - x_i M_(i+1)`` and ``M_h = 1``
   (for 64-QAM ``a = x_0 (4 - x_1 (2 - x_2))``). The bits are taken as
   independent, so the mean and variance follow with 16 fraction bits:

   * ``mu_h = 2^16`` and, for i from h-1 down to 1,
     ``mu_i = 2^(h-i+16) - ((tau_i mu_(i+1) + 2^15) >> 16)`` (20-bit
     unsigned);
   * ``mean = (tau_0 mu_1 + 2^15) >> 16`` (21-bit signed);
   * ``sq_j = (mu_j^2 + 2^15) >> 16`` for j from 1 to h-1 and
     ``sq_h = 2^16`` (24-bit unsigned);
   * ``var = (rho_0 sq_1 + rho_1 sq_2 + ... + rho_(h-1) sq_h + 2^15) >> 16``
     (25-bit unsigned), because each step adds
     ``(1 - tau_i^2) E[M_(i+1)]^2`` to the variance.

   For QPSK this gives ``mean = tau_0`` and ``var = rho_0``. Level k has the
   mean ``m_k = (mean_I, mean_Q)`` and the variance
   ``v_k = max(64, var_I + var_Q)``. The floor of 2^-10 squared lattice
   steps keeps the prior weight of a near-certain symbol finite.

Prior weights
   ``g_k = sigma^2 2^(2 sh) / v_k`` is in squared ``yh`` units per squared
   lattice step, the units of ``R^H R``. With ``bv`` the bit length of
   ``v_k``, ``Mv = 2^(bv + 17) // v_k`` (the normalized reciprocal, formed as
   ``M_k`` of QR), ``p = nv_m Mv`` with ``nv_m = 0`` taken as 1, and
   ``E = nv_e + 2 sh - bv - 1``:

   * ``g_k = min(2^40 - 1, p 2^E)`` when ``E >= 0``;
   * ``g_k = min(2^40 - 1, (p + 2^(-E-1)) >> -E)`` otherwise.

   At the ceiling a level's prior outweighs its channel column
   (``K_kk < 2^36``, below) at least 16 times.

Products
   ``K_kj = sum_{i<=k} conj(R[i][k]) R[i][j]`` for ``k <= j``, which depends
   on R alone and is formed once per group (37-bit signed parts, ``K_kk``
   real and below 2^36). Per RE,
   ``Y_k = sum_{i<=k} conj(R[i][k]) yh[i]`` (46-bit signed parts).

Augmented rows, for k = 0 to L-2 in order
   These are the rows of the Cholesky factor ``Ra`` of ``K + diag(g)`` and
   the forward substitution ``ya`` of ``Y + g m``. In exact arithmetic
   this is the QR of R stacked with the prior rows ``sqrt(g_k)``, applied
   to ``yh`` stacked with ``sqrt(g_k) m_k``. The Cholesky form is the smaller one in hardware,
   because its rows need one square root and one reciprocal each and no
   rotations. With the rows above already rounded:

   * ``T_k = sum_{i<k} |Ra[i][k]|^2``;
   * ``N[k][j] = K_kj - sum_{i<k} conj(Ra[i][k]) Ra[i][j]`` for j > k
     (38-bit signed parts);
   * ``V_k = Y_k - sum_{i<k} conj(Ra[i][k]) ya[i]`` (47-bit signed parts);
   * ``Da_k = max(2^20, K_kk + g_k - T_k)`` (41-bit unsigned),
     ``ra_k = isqrt(Da_k)`` (21 bits), ``ba_k`` its bit length and
     ``Ma_k = 2^(ba_k + 17) // ra_k``;
   * each part of ``Ra[k][j] = sat_20((N[k][j] Ma_k + 2^(ba_k+16)) >> (ba_k+17))``
     for j > k;
   * each part of ``gm_k = (g_k m_k + 2^15) >> 16`` (45-bit signed) and of
     ``ya[k] = sat_28(((V_k + gm_k) Ma_k + 2^(ba_k+16)) >> (ba_k+17))``,
     where ``V_k + gm_k`` is 47-bit signed.

   The floor on ``Da_k`` is QR's zero-diagonal threshold. It acts only when
   a layer has almost no channel weight left and almost no prior, and then
   keeps a rounding residue from being used as a divisor. The sum of
   ``|Ra[i][j]|^2`` over i < j is at most ``K_jj``, and ``|ya|`` stays below
   2^27, so the two saturations are there for safety and never act.

Look-ahead terms, for k = 1 to L-1
   ``alpha_k = max(0, K_kk - T_k)`` (36-bit unsigned), with ``N[k][j]`` and
   ``V_k`` as above, also for k = L-1. They are the Schur complement of the
   levels below k without the prior of level k itself. In the augmented
   system the look-ahead metric of one dimension is
   ``(ea - ra_k t)^2 - g_k (t - m_k)^2``, the distance to the augmented
   center ``ea`` with the level's Gaussian prior term taken out, and this
   is exactly ``alpha_k t^2 - 2 beta_k t`` plus a constant. The level's own
   prior therefore never enters its choice, and nothing cancels.

Descent, for k = L-1 down to 1
   ``beta_k = V_k - sum_{j>k} N[k][j] s_j`` (47-bit signed parts). The
   in-phase amplitude ``t_k`` is the amplitude of smallest

   ``F(t) = alpha_k t^2 - 2 beta_k.re t + 2^16 cI_k(t)``

   (exact, 52-bit signed), ties to the numerically smaller amplitude, and
   ``u_k`` is the same with ``beta_k.im`` and ``cQ_k``. The factor 2^16 takes the cost
   from metric units to squared ``yh`` units. With ``s_j`` odd and at most
   15, ``N[k][j] s_j`` and ``alpha_k t^2`` need only shifts and adds.

Leaf
   ``e_0 = yh[0] - sum_{j>0} R[0][j] s_j`` and the leaf is the leaf
   processor's choice of the detection algorithm note (Soft input). In exact arithmetic the
   look-ahead metric of level 0 is the Euclidean one plus a constant, so
   the leaf rule is the look-ahead choice there.

Outputs
   The path ``s_k`` for k = L-1 to 1 gives the excluded symbols of the
   initial levels, and ``s_0`` is the pending leaf. Along the path
   ``e_k = yh[k] - sum_{j>k} R[k][j] s_j`` (30-bit signed, as in the first
   descent) and ``PED_k = PED_(k+1) + DI_k(s_k) + cI_k(t_k) + cQ_k(u_k)``,
   saturating at DMAX, with ``PED_L = 0``. They take the place of the
   first descent's centers and partial distances, and the descent still
   counts ``L - 1`` nodes.

Special cases
   * With L = 1 there are no augmented rows, and the path is the leaf on
     ``e_0 = yh[0]``.
   * With every ``L_A`` at zero, ``m_k = 0``, ``v_k`` is the constellation's
     energy (2, 10, 42 or 170 squared lattice steps) and the costs are zero.
     Each level then takes the amplitude nearest ``beta_k / alpha_k``, the
     unbiased MMSE estimate of its layer given the levels above and with
     the levels below as Gaussian. This is an MMSE decision-feedback
     descent. It is not the first descent (the Babai point), whose centers
     leave the levels below out. Ties fall to the numerically smaller
     amplitude, as in the slice.
   * A zero-diagonal level k >= 1 can have ``alpha_k = 0``. F is then
     linear in t apart from the cost, and the choice can be an end of the
     constellation. A zero diagonal at level 0 takes the leaf rule
     with ``r = 0``.
   * A near-certain symbol has ``v_k`` at its floor, so ``g_k`` is 1,024
     times ``sigma^2 2^(2 sh)`` or the ceiling, and the levels above see it
     close to its mean.

Hardware
   We assume the look-ahead adds about 50 cycles to rotation's latency for
   a soft RE at L = 4, at the rate of one RE every 2 cycles. That is 8 for
   the moments and weights, 10 for each augmented row and 3 for each level
   of the descent, leaf included. A hard RE does not use it. At L = 4 the
   products per RE are:

   =================== ======================================== ============
   step                products                                 bits
   =================== ======================================== ============
   dimension moments   9 per dimension at 256-QAM, 72 in all    20 x 24
   prior weights       4 reciprocals, 4 products                12 x 18
   ``Y``               10 complex                               20 x 26
   row numerators      10 complex, 6 squared magnitudes         20 x 28
   row scalings        6 for ``Ra``, 3 for ``ya``, complex by   47 x 18
                       real
   prior terms         3 complex by real (``g_k m_k``)          40 x 21
   diagonals           3 square roots, 3 reciprocals            41, 21
   =================== ======================================== ============

   The descent itself uses adders only. The products of ``Y`` can come
   before the moments are known, and the rows follow one after the other
   because row k needs the rounded rows above it.

This integer path agreed with the floating-point one on 16,127 of the
16,128 REs of draws 1 to 8, the miss being a near tie at a slicing
threshold, and gave the same BER ratios, node counts, extrinsic MI and
turns as ``path`` on all eight draws. The model has since been rebuilt on
the Gram matrix (below), and this version is no longer in it.

Why the block does not have it yet
----------------------------------

Rotation was built with this arithmetic beside its first descent and
matched ``hsd_lookahead.py`` at unit level, but the result does not fit the
block as it stands:

* Its latency is 79 stages, so rotation takes 95 cycles for every RE in
  place of 16, because REs leave rotation in order and a hard RE waits
  behind a soft one. With QR's 97 cycles in minimum-residual order, QR and
  rotation take about 192 cycles, past the 134 cycles that the 32 REs between
  ingest and dispatch cover at line rate, so the throughput target fails.
* A cap-4 RE would need about 239 cycles even unloaded, against its bound
  of 216.
* Rotation grows from 16,327 flops and 15,301 um^2 to 215,583 flops and
  146,761 um^2 in its own synthesis (``make synth-unit UNIT=hsd_rotate``),
  ten times its size, most of it in the per-RE Cholesky and its divisions.

A look-ahead that fits needs a change of the architecture: the means-only
estimator, whose filter depends on the group alone and can be formed in QR
once per group, or a latency for soft REs that does not hold up the hard
REs behind them, with its own design review. Until then soft REs take the
slice descent, the variant "no seed" above.

Look-ahead on the Gram matrix
-----------------------------

The architecture now gives the look-ahead a unit of its own beside QR and
rotation, fed with the group's G, its channel columns and its exponent at
the start of the group and with the order once QR has fixed it. The unit
needs no R and no yh, so we rebuilt the arithmetic on G, and the detection
algorithm note (Look-ahead) fixes it bit for bit. The metric is the same as
above, with per-RE variances, the level's own prior taken out and its
exact cost put in, and ties to the numerically smaller amplitude. What
changed:

* The matrix is ``Ap + diag(g)`` with ``Ap`` taken from G by the order, in
  place of ``R^H R + diag(g)``, and the right-hand side is
  ``z 2^sh + g m`` with z formed from the RE's own y, in place of
  ``R^H yh + g m``. Both are exact before the chain rounds them to units of
  2^12 G units.
* The rows are a square-root-free LDL^H, so there is no square root. Each
  term of a row is one exact product of two row entries, rounded by the
  pivot's bit length and scaled by the pivot's reciprocal, so the product
  is formed while the reciprocal is looked up. The prior weight and the
  pivots take their reciprocals from one table of 257 entries with linear
  interpolation, within 2^-15, in place of divisions.
* Everything that does not need the order (moments, prior weights, z, the
  loaded diagonals and the costs) is formed per RE at intake and waits as
  a bundle of about 1.5 kbits at L = 4 and 256-QAM. Only the rows and the
  descent follow the order.
* ``z 2^sh`` reaches 2^48 G units with every H part at 1 LSB and full-scale
  y (design review, LA5). The widths are set for it and nothing saturates.

On the eight draws the integer path of levels 3 to 1 equals the
floating-point estimator on R and yh (``soft_model.lookahead_path``) on
16,125 of 16,128 REs, and the same estimator on Hn and y
(``soft_model.lookahead_path_gram``) on 16,127. The two floating-point
estimators differ on four REs, near ties that the rounding of R and yh
moves. On every other RE the integer path equals both, and on those four
it follows the one on Hn and y three times. An earlier form of the rows,
with a factor ``U = N / d`` rounded to 16 fraction bits, had 16,122, and
one RE of draw 4 that took another path raised that draw's ratio to 1.57.

``soft_study.py`` runs the unit's path with rotation's soft leaf as the
variant ``lookahead``. On every draw it gives the BER ratio, differing REs,
nodes and turns of "path, variance" above, which we reran beside it, and
its extrinsic MI within 0.0001:

================ ======================================== ====== ====== ===== ===== =========
variant          BER ratio, seeds 1 to 8                  pooled REs    nodes nodes extrinsic
                                                                 differ mean  p99   MI
================ ======================================== ====== ====== ===== ===== =========
unlimited        1 on every draw                          1      0      109.8 680   0.9892
lookahead        1.00 1.00 1.00 1.40 1.00 1.00 1.00 1.12  1.073  5      54.7  146   0.9899
================ ======================================== ====== ====== ===== ===== =========

The look-ahead has 395 bit errors in the eight draws against 368 for
unlimited search. It meets the 15% target pooled and on seven draws, and
misses it on draw 4 (1.40), as the floating-point path did. At 4 layers
and 256-QAM (``--seed 1``) it takes 65.8, 65.8 and 31.0 engine turns per
RE at 10, 20 and 30 dB, and no RE was cut.

Commands, from ``dv/model``:

* ``python soft_study.py --seed 1 --variants lookahead path`` (accuracy and
  turns, 53 s with two workers);
* ``python soft_study.py --seed N --skip-throughput --variants lookahead
  path`` for N = 2 to 8 (about 25 s each);
* ``python -m pytest -q test_lookahead.py`` (52 tests, about 50 s), which
  also counts the agreement on the eight draws.

Full-metric descent
-------------------

As a second attempt at the budgeted-accuracy target we chose every level
of a soft RE's first descent above the leaf on the full metric. Per
dimension the level takes the amplitude of smallest
``r^2 t^2 - 2 r e t + 2^16 c(t)``, which is the squared distance to the
center plus the scaled cost, less a constant. The value is exact and ties
go to the earlier amplitude in zigzag order, so with zero costs the choice
is the slice. The centers are formed along the chosen path, and the leaf is
the soft leaf as before. This is the greedy descent of the tables above in
integers, with no estimator.

We ran it in ``soft_study.py`` as the variant ``descent``, which passes
``soft_model.full_metric_path`` to the search as the first path, on the same
eight draws and settings as above. While the descent was the model's own, the
variant matched ``detect`` turn for turn and in every LLR on 120 REs of
draw 1 at grants from 4 to 512. The variant ``none`` is the slice descent, and its rerun reproduced the "no
seed" row above on every draw. The reference stays exact. Started from the
full-metric descent, the unlimited search finds the same D and ML bits on
all 16,128 REs, so the 368 unlimited bit errors do not change. Its LLRs
differ on 14% to 17% of REs because the adaptive radius depends on the
order of the leaves.

==================== ======================================== ====== ====== ===== ===== =========
variant              BER ratio, seeds 1 to 8                  pooled REs    nodes nodes extrinsic
                                                                     differ mean  p99   MI
==================== ======================================== ====== ====== ===== ===== =========
no seed (slice)      4.67 4.98 3.93 3.68 3.85 2.02 3.94 6.92  3.997  176    56.2  175   0.9429
full-metric descent  2.47 1.88 1.20 1.92 1.54 1.32 1.27 4.12  1.837  54     55.5  166   0.9769
==================== ======================================== ====== ====== ===== ===== =========

The full-metric descent has 676 bit errors in the eight draws against the
slice descent's 1,471. Its leaf is the a posteriori point on 87.0% of REs
against 77.1%. On draws 1 to 4 it gives exactly the figures of "path,
greedy", the same descent in floating point. At 4 layers and 256-QAM
(``--seed 1``) it takes 65.8, 65.8 and 31.4 engine turns per RE at 10, 20
and 30 dB, against 65.8, 65.8 and 32.1 for the slice descent, and no RE was
cut.

The full-metric descent does not meet the 15% target. It misses it on every
draw, at 1.20 to 4.12, and pooled at 1.84. It halves the errors of the
slice descent, and the look-ahead estimator is still needed for the rest.

Rotation needs no estimator and no division for it. At each level above the
leaf and for each dimension it forms the exact quadratic for every
amplitude and takes the minimum with the zigzag tie order, as the leaf
processor does at level 0. With t odd and at most 15, ``r^2 t^2`` and
``2 r e t`` are shifts and adds of ``r^2`` (one product per level, which
depends on the group alone) and ``r e`` (one product per dimension). The
levels follow one another, because each center needs the symbols above it.

Rotation was built with it and met its own synthesis at +183 ps with
349,186 cells, 49,724 flops and 49,446 um^2 (``make synth-unit
UNIT=hsd_rotate``), 70% more than the slice descent, and the top-level
tests passed on it. Each level took three stages in place of two, so
rotation took 20 cycles for every RE in place of 16. On the RTL the
budgeted a posteriori BER was 1.488e-3 against 8.267e-4 unlimited over the
2,016 REs of ``make measure HSD_FULL=1`` (1.80 x), with an extrinsic MI of
0.9807 against 0.9900, and 1.00 x over the 384 REs of
``test_reduced_soft_ber``. The four cycles, though, hold every RE four
cycles longer between ingest and dispatch, where the admission limit of 32
REs applies, and the sustained rate with soft input at group 12 rose to
4.219 and 4.193 cycles per RE at 10 and 20 dB (``test_reduced_soft_throughput``
of ``make test``, target 4.19), while the hard rate at group 4 and 20 dB
rose to 4.189. Because the descent missed the accuracy target anyway and
broke the rate target, it was taken out of the block again, and soft REs
keep the slice descent. With it the same run gives 4.030e-3 against
8.267e-4 (4.87 x) and an extrinsic MI of 0.9408 against 0.9893, near the
model's 4.67 x on draw 1.

Commands, from ``dv/model``:

* ``python soft_study.py --seed N --skip-throughput --variants descent none
  --check-reference`` for N = 1 to 8 (50 to 70 s each with two workers);
* ``python soft_study.py --seed 1 --variants descent none`` (accuracy and
  turns, 112 s).
