Detection algorithm and number formats
======================================

This note fixes the arithmetic of the detector bit for bit. The reference
model in ``dv/model`` reproduces it, and the RTL must match it exactly. Every
integer below is exact unless a rounding or saturation is named. ``>>`` is an
arithmetic shift (floor), ``isqrt`` is the floor of the square root, and
``sat_N`` clamps to the range of an N-bit signed integer. Complex values are
pairs of integers, and ``conj(a) b = (ar br + ai bi) + j (ar bi - ai br)``.

Constellation
-------------

Symbols are points of the odd-integer lattice. A Qm-bit symbol has
``P = 2^(Qm/2)`` amplitudes per dimension, ``-(P-1), ..., -1, 1, ..., P-1``.
The labels follow the NR Gray mapping of TS 38.211, Section 5.1. The even bits
b0, b2, ... select the in-phase amplitude and the odd bits b1, b3, ... the
quadrature amplitude, with the same table in both dimensions:

======== =======================================================
Qm       amplitude for (b0 b2 b4 b6), in-phase shown
======== =======================================================
2        0: +1, 1: -1
4        00: +1, 01: +3, 10: -1, 11: -3
6        b0 sets the sign, (b2 b4) 00: 3, 01: 1, 10: 5, 11: 7
8        b0 sets the sign, (b2 b4 b6) 000: 5, 001: 7, 010: 3, 011: 1,
         100: 11, 101: 9, 110: 13, 111: 15
======== =======================================================

The channel estimator supplies the channel of one lattice step, so the
received vector is ``y = H a + n`` with ``a`` on the odd-integer lattice. The
estimator folds the modulation's normalization (1/sqrt(2), 1/sqrt(10),
1/sqrt(42), 1/sqrt(170)) into H.

Layers, levels and order
------------------------

QR assigns the L layers to levels 0 to L-1 by an order ``pi``, where
``pi[k]`` is the layer at level k. Level k is row k of the upper-triangular R.
The search starts at the root, level L-1, and its leaves are at level 0.

* Natural order: ``pi[k] = k``.
* Sorted QR: level 0 first, then upward, each step takes the remaining layer
  with the smallest Schur diagonal ``D`` (defined below), ties to the lowest
  layer number.
* Minimum residual: the order whose Babai solution for the group's pilot has
  the smallest cumulative residual, defined in its own section below.

QR of one group
---------------

Channel normalization
   ``m`` is the largest of ``|re|`` and ``|im|`` over the group's L columns
   and four antennas. The group exponent ``sh`` (0 to 15) is the smallest
   value with ``m << sh >= 2^15``, or 0 when ``m = 0`` or ``m >= 2^15``.
   ``Hn = H << sh`` (18-bit signed).

Gram matrix
   ``G[i][j] = sum over antennas a of conj(Hn[a][i]) Hn[a][j]``, exact
   (37-bit signed parts).

Cholesky rows, for k = 0 to L-1 in order ``pi``
   With ``Ap[i][j] = G[pi[i]][pi[j]]`` and the already rounded rows of R:

   * ``D_k = Ap[k][k] - sum_{i<k} (R[i][k].re^2 + R[i][k].im^2)``.
   * If ``D_k < 2^20`` the diagonal is zero: ``R[k][k] = 0``, row k of R and
     of W is zero, and the layer's zero-diagonal flag is set. The layer is
     still searched, and its bits are still detected through the other rows.
   * Otherwise ``R[k][k] = isqrt(D_k)`` (at most 18 bits), ``b_k`` is its bit
     length and ``M_k = (2^(b_k + 17)) // R[k][k]``, a value in
     (2^17, 2^18].
   * For j > k: ``N = Ap[k][j] - sum_{i<k} conj(R[i][k]) R[i][j]`` and each
     part of ``R[k][j] = sat_20((N * M_k + 2^(b_k+16)) >> (b_k+17))``.
   * W row k, for each antenna a:
     ``V = conj(Hn[a][pi[k]]) * 2^17 - sum_{i<k} conj(R[i][k]) W[i][a]`` and
     each part of ``W[k][a] = sat_20((V * M_k + 2^(b_k+16)) >> (b_k+17))``.
     W has 17 fraction bits.

   In sorted mode the Schur diagonal of every remaining layer is formed with
   the rows already chosen, the smallest is taken for level k, and then row k
   is computed as above. ``D`` of a candidate layer c is
   ``G[c][c] - sum_{i<k} |R[i][c]|^2`` using that layer's column of the rows
   above.

Minimum-residual order
----------------------

The order is chosen per group from its pilot, the group's first received
vector ``yp``. A group whose pilot never arrived (its REs are all erased) is
scored with ``yp = 0``. Every one of the L! orders is scored, and each score
uses exactly the R rows that the Cholesky rows above give for that order,
zero-diagonal rule included.

Order index
   The orders are numbered 0 to L! - 1 in lexicographic order of the tuple
   ``(pi[0], ..., pi[L-1])``, so index 0 is the natural order.

Pilot products
   ``z_l = sum over antennas a of conj(Hn[a][l]) yp[a]``, exact.

Forward substitution, k = 0 to L-1
   ``v_k = z_{pi[k]} * 2^sh - sum_{i<k} conj(R[i][k]) u_i`` and each part of
   ``u_k = sat_26((v_k * M_k + 2^(b_k+16)) >> (b_k+17))``, with ``u_k = 0``
   on a zero diagonal. ``u`` plays the part of ``yh`` for the pilot.

Babai residuals, k = L-1 down to 0
   ``f_k = u_k - sum_{j>k} R[k][j] t_j`` (exact), ``t_k`` is the slice of
   ``f_k`` with ``r = R[k][k]`` (section on slicing below) and
   ``Q_k = Q_{k+1} + DI_k(t_k)`` with ``Q_L = 0``, all as in the first descent.
   The rows that are not decided yet keep the residual
   ``g_m = u_m - sum_{j>=k} R[m][j] t_j`` for m < k (exact), and the
   residual of the partial Babai solution down to level k is
   ``rho_k = Q_k + sum_{m<k} (min(DMAX, g_m.re^2 >> 16) + min(DMAX, g_m.im^2 >> 16))``,
   summed exactly.

Score
   ``S(pi) = rho_0 + rho_1 + ... + rho_{L-1}`` (exact, 36 bits), the residual
   of every partial Babai solution from level L-1 down, added up. The
   residuals are formed column by column from the right, as the first
   reference document's Fig. 8 does.

The order with the smallest score wins, ties to the lowest order index. QR
then computes R and W for that order exactly as for a fixed order. Row k of R
depends only on ``pi[0..k]``, so the 24 orders of four layers need
4 + 12 + 24 + 24 distinct rows.

Rotation of one RE
------------------

* ``S_k = sum_a W[k][a] y[a]`` (plain complex product, exact) and
  ``yh[k] = sat_26((S_k * 2^sh + 2^16) >> 17)`` per part.
* First descent, for k = L-1 down to 0:
  ``e_k = yh[k] - sum_{j>k} R[k][j] s_j`` (30-bit signed, exact),
  ``s_k`` is the slice of ``e_k`` (below) and
  ``PED_k = PED_{k+1} + DI_k(s_k)`` with ``PED_L = 0``.
* LLR scale. The noise variance field holds ``nv_m`` (12 bits) and ``nv_e``
  (4 bits), ``sigma^2 = nv_m 2^nv_e`` in squared input LSBs per complex
  antenna. ``nv_m = 0`` is taken as 1. With ``bn`` the bit length of
  ``nv_m``, ``INVN = 2^(16 + bn) // nv_m`` (18 bits) and
  ``LSH = 2 sh + nv_e + bn - F``, where F is the descriptor's LLR fraction
  bits.
* Fixed clip radius, in metric units:
  ``RCLIP = max(1, min(2^32 - 1, (clip * nv_m * 2^(nv_e + 2 sh)) >> (16 + F)))``,
  with ``nv_m = 0`` taken as 1, as for the LLR scale.
  The floor of 1 keeps a clip level finer than one metric unit from clipping
  every counter distance to D, which would give zero LLRs that are no ties.

Distances
---------

Distances are 32-bit unsigned and saturate at ``DMAX = 2^32 - 1``, which also
means "not reached". At level k with center numerator ``e`` (complex) and
``r = R[k][k]``, a symbol with amplitudes (t, u) has the distance increment

   ``DI(t, u) = min(DMAX, A(t) + B(u))``, with
   ``A(t) = min(DMAX, (e.re - r t)^2 >> 16)`` and
   ``B(u) = min(DMAX, (e.im - r u)^2 >> 16)``.

Partial distances add with saturation at DMAX.

Slice and zigzag order of one dimension
----------------------------------------

For a dimension with numerator x (``e.re`` or ``e.im``) and r:

* The slice is ``-(P-1) + 2 n``, where n counts the thresholds
  ``T in {-(P-2), ..., -2, 0, 2, ..., P-2}`` with ``x > r T`` (strict). A
  numerator exactly on a threshold slices to the lower amplitude. With
  ``r = 0`` the slice is ``P-1`` when ``x > 0`` and ``-(P-1)`` otherwise.
* The zigzag sequence ``Z[0..P-1]`` starts with the slice and keeps the
  visited amplitudes as an interval ``[lo, hi]``. Each next amplitude is
  ``hi + 2`` when ``lo - 2`` is off the constellation, ``lo - 2`` when
  ``hi + 2`` is off it, else ``lo - 2`` when ``2 x <= r (lo + hi)`` and
  ``hi + 2`` otherwise.

``AZ[i] = A(ZI[i])`` and ``BZ[i] = B(ZQ[i])``, where ZI and ZQ are the
in-phase and quadrature zigzag sequences. Both are non-decreasing.

Enumeration of one level
------------------------

A level k of 1 or more enumerates its children by the columns and rows of
the constellation in zigzag order. Column i (0 to P-1) holds the symbols with
in-phase amplitude ``ZI[i]``, row j those with quadrature amplitude
``ZQ[j]``, and symbol (i, j) has the increment ``AZ[i] + BZ[j]`` (saturated)
and the partial distance ``PED_{k+1}`` plus its increment (saturated,
``PED_L = 0``).

The level keeps

* for each column, the first row ``c_i`` that it has not given out (P once
  the column is used up);
* a valid flag for each column and each row;
* its ready candidate ``N_k``, a symbol or none.

When the level starts, every ``c_i`` is 0 and every flag is set. Taking
symbol (i, j) out of the level sets ``c_i = j + 1``. With the counts as they
stand, the minimum of column i is symbol (i, c_i) when ``c_i < P``, and the
minimum of row j is symbol (i, j) for the smallest i with ``c_i <= j``, when
there is one. ``AZ`` and ``BZ`` are non-decreasing, so these are the
smallest partial distances left in each column and row.

Thresholds
   For level k with the path above it, the ML bits m and the clipped counter
   distances ``lam'`` (section on the radius):

   * ``base_k`` is the largest ``lam'[b]`` over the bits of the levels below
     k and the bits of the levels above k whose path bit differs from
     ``m[b]``;
   * the threshold of column i is the largest ``lam'[b]`` over the in-phase
     bits b of level k (even q) where the bit of ``ZI[i]`` differs from
     ``m[b]``, and 0 when there is none;
   * the threshold of row j is the same over the quadrature bits (odd q) and
     ``ZQ[j]``.

   A column or row can give an update when its minimum has a partial
   distance below ``base_k`` or below its own threshold.

Selection
   1. Each valid column and row keeps its flag only when it has a minimum
      and that minimum can give an update. A cleared flag stays cleared
      until the level starts again.
   2. Of the minima of the valid columns and rows, the one with the smallest
      increment is chosen, ties to the smaller column i and then to the
      smaller row j.
   3. The chosen symbol is taken out of the level and becomes ``N_k``. With
      no valid column or row left, ``N_k`` is none.

A selection takes out only the chosen symbol. Symbols that it passes over in
its column lie in cleared rows of a cleared column and are never offered
again. Skipping costs no turn, whatever the number of columns and rows it
passes over.

A flag is cleared only when the minimum is at or above ``base_k``, which is
at least D. Counter distances only fall, and a bit that starts to differ
from m later takes an ML distance no larger than that D. While the radius is
none or fixed, a cleared column or row therefore could not have given an
update later either, and unlimited search with radius none still finds the
exact ML point and counter distances of the quantized inputs.

Search state
------------

Per RE the engine keeps:

* the path: for each level k above the pending node, the chosen symbol
  ``s_k``, its partial distance ``PED_k`` and the level's enumeration state;
* the pending node: its level k, and either a symbol with its partial
  distance or none;
* ``D`` (ML distance, starts at DMAX), the ML bits ``m`` (one per coded bit
  of the RE, start at 0) and the counter distances ``lam[b]`` (start at
  DMAX), for up to 32 bits;
* the radius state of the section on the radius;
* the node count n, the node limit g and, for a budgeted RE, its average
  budget A and whether it is in its tail (section on the tail).

Bits are indexed by level: bit q of the symbol at level k is coded bit
``k Qm + q``.

The pending node s at level k with partial distance p passes when
``p < lam'[b]`` for at least one relevant bit b:

* every bit of the levels below k;
* at level k, every bit when k = 0, and otherwise the bits where s differs
  from ``m[b]``;
* the bits of the levels above k whose path bit differs from ``m[b]``.

At k = 0 every bit of the leaf level is relevant, because the leaf update
also lowers counter distances through the leaf's counter-symbols. At
k >= 1 the test is the selection's test for the column and row of s. The
engine builds no maximum. It compares the partial distance with every
relevant ``lam'[b]`` in parallel.

Initial state
-------------

Rotation's first descent gives the path for levels L-1 to 1 and the pending
node at level 0, the slice, with ``PED_0``. At each level k from 1 to L-1 the
slice (0, 0) has been taken out, and ``N_k`` is the result of one selection
with every ``lam'[b]`` at DMAX, which is the second child in increment order
unless every other child saturates. The descent counts ``L - 1`` nodes, so
the search starts with ``n = L - 1``. The engine sets up these levels in
cycles of its own, which are not nodes. An RE whose grant ends it at its
first leaf never selects at these levels, so the engine leaves them without
set-up (architecture note, Data path), and its nodes and results do not
change.

Turns
-----

Every turn handles the pending node at level k and counts one node
(``n = n + 1``). A turn at level k >= 1 with a pending symbol first runs the
selection of level k with the thresholds as they stand at the start of the
turn, which gives the level's new ``N_k``. Then exactly one of these rules
applies:

Descend
   The node passes and k > 0. It joins the path as ``s_k`` with ``PED_k``.
   ``e_{k-1} = yh[k-1] - sum_{j>=k} R[k-1][j] s_j`` is formed and level k-1
   starts. Its slice (0, 0) is taken out and is the pending node, with
   ``PED_k + AZ[0] + BZ[0]``.

Leaf
   The node passes and k = 0. The leaf update and the radius update run.

Skip
   The node fails and k > 0. When the new ``N_k`` is a symbol it becomes the
   pending node at level k. Otherwise the level is done, as under Up.

Up
   The pending node is none (k > 0), or the node fails at k = 0.

After Leaf, after a failed leaf, after Up and after a Skip that finds the
level done, the search moves up: if k = L-1 the tree is exhausted, and
otherwise the pending node becomes ``N_{k+1}`` at level k+1 (possibly none)
with partial distance ``PED_{k+2}`` plus its increment. After Leaf or a
failed leaf with L = 1 the tree is exhausted.

The first turn of every RE is the leaf of the first descent, which always
passes, even when its partial distance has saturated at DMAX. A candidate
chosen by a selection passes at once if nothing changes before its turn,
but ``N_{k+1}`` was chosen before the subtree below it was searched, so it
is tested again when the search comes back to it.

Tail
----

A budgeted RE searches with the tests above until it has counted its own
average budget. It then keeps searching the same tree, from the same state,
for its ML point alone, and only the REs that still run short draw from the
pool.

* The RE is in its tail from the start of the first turn at which
  ``n >= A``, so the first tail node is node A + 1, and it stays in its tail
  until the search ends. Unlimited REs never enter a tail.
* In the tail every ``lam'[b]`` in the thresholds of the selections and in
  the test of a pending node at level 1 or above is replaced by D. A column
  or row keeps its flag only when its minimum has a partial distance below
  D, and such a node passes only when its partial distance is below D.
* The leaf level is not switched. A leaf is tested with ``lam'`` and
  updated as before the switch, so a tail leaf with ``d >= D`` still lowers
  the counter distances that it reaches, and an exact tie gives an LLR of 0.
* The switch changes nothing else. The turn rules, the node count (one per
  turn), the radius update and ``lam'`` for the LLRs are as above.
* The first turn starts with ``n = L - 1 < A``, so the first leaf is never
  a tail node and passes as always. With ``A = L`` the tail starts at node
  L + 1. With L = 1 the tree is exhausted after the first leaf, so such an
  RE never enters its tail. An RE whose grant was trimmed below A never
  counts node A + 1.
* The finish-by time cuts a tail like any other search, after its last
  whole turn. The RE has searched in its tail when it counted node A + 1,
  whatever ended it.

A tail leaf with ``d >= D`` changes neither D nor m, and the tests of the
levels above the leaves compare with D alone. Whether a leaf passes changes
no move either, because the search goes up after a leaf in both cases. The
node order, the node count and the ML distance of a tail are therefore the
same as if the leaf level were switched too, and only the counter distances
and the radius state differ.

Every flag that was cleared before the switch had its minimum at or above
``base_k``, which is at least D, and D only falls. Every node that failed
before the switch had a partial distance at or above each relevant
``lam'[b]``, and every ``lam'[b]`` is at least D. A tail that exhausts the
tree therefore ends with the ML distance of the quantized inputs, under
every radius code.

Leaf update
-----------

The leaf x has bits ``xb``, distance ``d = PED_0`` and, for every bit q of
level 0, the counter-symbol distance ``dc[q]``: the distance through the same
path of the closest level-0 symbol whose bit q is flipped.

* For an in-phase bit q: ``dc[q] = PED_1 + min over t with bit q flipped of
  A(t) + B(u_x)``.
* For a quadrature bit q: ``dc[q] = PED_1 + A(t_x) + min over u with bit q
  flipped of B(u)``.

Here ``PED_1`` is the parent's partial distance (0 when L = 1) and all sums
saturate.

New ML point (``d < D``, strict, and always for the first leaf of an RE)
   For every bit with ``xb[b] != m[b]``, ``lam[b] = D``. Then ``m = xb`` and
   ``D = d``. Then for every level-0 bit q, ``lam[q] = min(lam[q], dc[q])``.

Otherwise (``d >= D``)
   For every bit with ``xb[b] != m[b]``, ``lam[b] = min(lam[b], d)``. For
   every level-0 bit q with ``xb[q] == m[q]``,
   ``lam[q] = min(lam[q], dc[q])``.

Radius
------

The descriptor's RADIUS field sets how the counter distances are clipped.
``lam'[b]`` is the value that the tests, the selection and the LLRs use, and
all sums saturate at DMAX:

* RADIUS 0, none: ``lam'[b] = lam[b]``.
* RADIUS 1, fixed: ``lam'[b] = min(lam[b], D + RCLIP)``.
* RADIUS 2 to 7, adaptive:
  ``lam'[b] = min(lam[b], D + RCLIP, D + rho[s(b)])``.

The adaptive codes pick the spheres and the schedule of the first reference
document, Section IV. Bit b is bit q of level k.

==== ======================= ===================== ========
code spheres                 sphere s(b)           schedule
==== ======================= ===================== ========
2    one over all bits       0                     scheme 1
3    one over all bits       0                     scheme 2
4    one per level           k                     scheme 1
5    one per level           k                     scheme 2
6    two per level           2k for even q,        scheme 1
                             2k+1 for odd q
7    two per level           as code 6             scheme 2
==== ======================= ===================== ========

A sphere covers only the RE's own bits. Each sphere has a radius ``rho``
and an armed flag. At load every ``rho`` is DMAX and no sphere is armed.
After the leaf update of every leaf, with ``D_old`` and ``m_old`` the values
before it:

* The first leaf of the RE arms every sphere. It is the first Babai point
  and never sets a radius itself.
* A later leaf that is a new ML point gives every sphere that holds a bit
  with ``xb[b] != m_old[b]`` the radius ``rho = D_old - d`` and disarms it,
  because the old ML point is now its counter-Babai point. Under scheme 2
  every other sphere is armed. Under scheme 1 the others keep their state.
* Any other leaf gives every armed sphere in which some ``lam[b]`` went down
  the radius ``rho = x - D``, where x is the smallest new ``lam[b]`` among
  the sphere's bits that went down, and disarms it, but only when
  ``x > D``. That leaf is the sphere's counter-Babai point. A leaf at the ML
  distance leaves the sphere armed, because a radius of 0 would clip every
  counter distance of the sphere to D and give zero LLRs that are no ties.

Under scheme 1 a sphere is therefore armed only from the first leaf until its
first counter-Babai point. Under scheme 2 every new ML point arms the spheres
that it did not set. With one sphere over all bits every new ML point sets
the sphere itself, so codes 2 and 3 give the same results.

Ending
------

The search ends after the turn that

* exhausts the tree (status: complete);
* makes n equal to the grant g that the context held at the start of the
  turn (budget exhaustion, and also cap limit when g equals the
  descriptor's cap);
* makes n equal to ``2^18 - 1`` in unlimited mode (node limit, an error);

or at the finish-by time (cut). When a turn both exhausts the tree and
reaches g, the RE is complete. A top-up that lands while a turn is in
flight raises the grant for the next turn only, so it cannot extend a turn
that ends the search. A tail ends in the same ways, and the status
beat reports it with TAIL. The node order depends only on the RE's inputs
and A, so the model, given A and the node count from the status stream,
reproduces every RE, and predicts the count itself when the RE is complete.

LLRs
----

For every coded bit b, with ``lam'[b]`` as in the section on the radius:

* If ``lam[b] = DMAX`` (never reached), the magnitude is the clip level.
* Otherwise ``delta = lam'[b] - D`` and
  ``mag = min(clip, (delta * INVN + 2^(LSH-1)) >> LSH)`` for ``LSH >= 1``,
  or ``mag = clip`` if ``LSH < 1`` and ``delta > 0``. When ``delta > 0`` and
  the rounded value is 0, ``mag = 1``. ``delta = 0`` gives 0.
* The LLR is ``+mag`` when ``m[b] = 0`` and ``-mag`` when ``m[b] = 1``.

The tail changes which nodes are visited but not this rule, so a bit whose
counter-hypothesis neither the search nor its tail reached keeps the clip
level with the ML sign.

LLR is ln P(b=0)/P(b=1) with F fraction bits, so ``delta`` stands for
``delta 2^(16 - 2 sh) / sigma^2`` in natural units. Erased REs leave all
zeros. A zero LLR of a searched RE is an exact tie.

The bits leave in original layer order, layer ``l = pi[k]`` giving bits
``k Qm`` to ``k Qm + Qm - 1`` in the order b0 first.

Soft input
----------

An allocation with SOFT searches the same tree with a metric that adds an a
priori cost for every decided bit to the Euclidean partial distance. Every
rule above holds unless this section changes it. With every a priori LLR
at zero the metric is the hard one, and at L = 1 the search is the hard
search node for node. At L >= 2 it starts from the look-ahead path (First
descent below), which is not the slice descent, so its node order and
budgeted results can differ from the hard search. With unlimited budget and
radius none its ML point and LLRs are still the hard search's.

A priori costs
   The RE's byte ``L_A`` of bit b (-128 read as -127) gives the preferred
   bit ``p_b`` (1 when ``L_A < 0``, else 0) and the cost in metric units

   ``a_b = min(2^24 - 1, (|L_A| nv_m 2^(nv_e + 2 sh) + 2^(15 + FA)) >> (16 + FA))``

   with ``nv_m = 0`` taken as 1, as for the LLR scale. An RE with ZAPR and
   an erased RE have ``L_A = 0`` on every bit, so ``a_b = 0`` and
   ``p_b = 0``. Bits are indexed by level, as in the search state.

Symbol cost
   At level k the in-phase cost of amplitude t, ``cI_k(t)``, is the sum of
   ``a_b`` over the in-phase bits b of level k where the bit of t differs
   from ``p_b``, and ``cQ_k(u)`` is the same over the quadrature bits. A
   symbol costs ``cI_k(t) + cQ_k(u)``, at most 27 bits, so this sum never
   saturates.

Metric
   A node's partial distance is its parent's plus ``DI_k(s)`` plus the
   symbol cost, saturating at DMAX. Every test on a node, the leaf update
   and ``D`` use this metric. The zigzag order, the columns and rows, the
   selection's choice by the smallest increment ``AZ[i] + BZ[j]`` and its
   ties are those of the hard search, so the selection no longer sorts the
   full metric.

Bounds of the selection
   A flag is kept on a lower bound of every symbol that its column or row
   still holds, never on its minimum alone. With ``j0`` the first row that
   column i has not given out (the excluded symbol below passed over):

   * column i: ``PED_{k+1} + AZ[i] + BZ[j0] + cI(ZI[i]) + min_{j >= j0} cQ(ZQ[j])``;
   * row j, whose minimum lies in column ``i0``: ``PED_{k+1} + AZ[i0] + BZ[j] + cQ(ZQ[j]) + min cI(ZI[i])``
     over the columns i that still hold row j (``c_i <= j``, the excluded
     symbol left out).

   The bound takes the place of the minimum's partial distance in the test
   against ``base_k`` and the column's or row's threshold. The ready
   candidate ``N_k`` carries its full partial distance. A pending node is
   tested on its full partial distance and, when it fails, is skipped
   alone, as in the hard search.

Leaf
   The node at level 0 is not the slice. For each dimension the leaf takes
   the amplitude of smallest ``A(t) + cI_0(t)`` (``B(u) + cQ_0(u)``), ties to
   the earlier amplitude in zigzag order, so with zero costs it is the
   slice. Its partial distance is ``PED_1`` plus the two minima. The
   counter-symbol distance of an in-phase bit q is
   ``dc[q] = PED_1 + min over t with bit q flipped of (A(t) + cI_0(t)) + B(u_x) + cQ_0(u_x)``,
   and of a quadrature bit the same with the dimensions exchanged. The
   leaf update is otherwise unchanged.

First descent
   A soft RE at L >= 2 takes the symbols of levels L-1 to 1 from its
   look-ahead path (section Look-ahead below) in place of the slices.
   Rotation forms the centres ``e_k`` and the partial distances along that
   path as for a hard RE, adds the symbol costs to the partial distances
   and ends in the soft leaf above at level 0. A soft RE at L = 1 has no
   path and takes the soft leaf on ``e_0 = yh[0]``. At each level above the
   leaf the engine takes the path's own symbol out at the start: every
   ``c_i`` starts at 0, a column whose first row not given out is that
   symbol passes over it, and a row leaves it out of its columns. Levels
   that the search starts itself take out the slice, as in the hard search.

Radius in extrinsic mode
   With POST at 0 the clip acts on the extrinsic LLR. A bit whose ML bit
   equals ``p_b`` is clipped to ``D + RCLIP + a_b`` and any other bit to
   ``D + max(0, RCLIP - a_b)``, and each adaptive sphere's ``D + rho`` moves
   the same way. A sphere whose rho is DMAX bounds nothing. With POST at 1
   the radius is the hard one. Sums saturate at DMAX.

LLRs of a soft RE
   The a posteriori LLR ``L_D`` follows the rule of the section on LLRs
   without the clip, with its magnitude saturated at 2,047: the magnitude
   is ``min(2047, (delta * INVN + 2^(LSH-1)) >> LSH)`` for ``LSH >= 1`` and
   2,047 for ``LSH < 1``, both when ``delta > 0``, and 1 when a nonzero
   ``delta`` rounds to 0.

   * POST at 1: the LLR is ``L_D`` clipped to the clip level.
   * POST at 0: ``L_A`` is aligned to F, ``LA_F = L_A 2^(F - FA)`` when
     ``F >= FA`` and otherwise the magnitude is rounded half away from zero,
     ``LA_F = sign(L_A) ((|L_A| + 2^(FA - F - 1)) >> (FA - F))``, and the
     LLR is ``L_D - LA_F`` clipped to the clip level.
   * A bit whose counter-hypothesis was never reached leaves the clip level
     with the ML sign in both modes.
   * Zero-diagonal layers follow these rules like any other, as in the hard
     search, and erased REs leave zeros in both modes.

   Because ``|LA_F| <= 1024``, the saturation of ``L_D`` at 2,047 never
   changes an extrinsic LLR.

Look-ahead
----------

The look-ahead unit gives every searched soft RE at L >= 2 the symbols of
levels L-1 to 1 of its first descent. Each level, from the root down,
takes per dimension the amplitude of smallest look-ahead metric: the
distance of the system ``Ap + diag(g)`` with right-hand side
``z 2^sh + g m`` at that level, with the levels below left to their linear
MMSE estimate given their a priori means and variances, the level's own
Gaussian prior taken out and its exact a priori cost put in. Ties go to
the numerically smaller amplitude.

The arithmetic is split in two. The intake runs per RE in layer order as
soon as the RE and its group's channel part are in, and does not need the
order. The chain runs once the group's order is known, from the intake's
results (the bundle), the group's G and the order. We chose this split
because the bundle is about 1.5 kbits per RE at L = 4 and 256-QAM, while
precomputing the inverse for every layer subset, or the first rows for
every order prefix, needs 2.5 to 5.5 kbits per RE, and about 20 REs wait
for a minimum-residual order at line rate.

Here ``rnd(x, s) = (x + 2^(s-1)) >> s`` for s >= 1 and ``x 2^-s`` for
s <= 0, applied to each part of a complex value. G units are the units of
G. The chain works in units of 2^12 G units, and a cost of c metric units
is ``16 c`` there.

Reciprocal
   One table of 257 entries, 19 bits unsigned, serves the prior weight and
   every pivot: ``RT[i] = floor(2^26 / (256 + i) + 1/2)`` for i = 0 to 256,
   so ``RT[0] = 2^18`` and ``RT[256] = 2^17``. A constant script generates
   it. For x >= 1 of bit length b, ``top = floor(x 2^(17-b)) - 2^16``,
   ``i = top >> 8``, ``f = top & 255`` and

   ``recip(x) = RT[i] - (((RT[i] - RT[i+1]) f + 128) >> 8)``,

   which lies in [2^17, 2^18]. ``1/x`` is then ``recip(x) 2^-(17+b)`` within
   a relative error of 2^-15.

Intake, per RE and layer l
   The RE's bytes are in output order, and a ZAPR RE takes every byte as 0.

   * Costs ``a_b`` and preferred bits ``p_b`` as in the section on soft
     input.
   * Bit moments ``tau_b`` (18-bit signed) and ``rho_b`` (17-bit unsigned)
     from the tables ``TANH[x] = round(2^16 tanh(x/16))`` and
     ``SECH2[x] = round(2^16 / cosh^2(x/16))``, x = 0 to 127, both rounded
     half up, with ``x = min(127, |L_A| 2^(3 - FA))``, -128 read as -127,
     ``tau_b = TANH[x]`` for ``L_A >= 0`` and ``-TANH[x]`` otherwise, and
     ``rho_b = SECH2[x]``.
   * Dimension moments, 16 fraction bits. A dimension has ``h = Qm/2``
     bits (b0, b2, ... in-phase, b1, b3, ... quadrature), with tau and rho
     of its i-th bit written ``tau_i``, ``rho_i``. ``mu_h = 2^16``,
     ``mu_i = 2^(h-i+16) - rnd(tau_i mu_(i+1), 16)`` for i = h-1 down to 1
     (20-bit unsigned), ``mean = rnd(tau_0 mu_1, 16)`` (21-bit signed),
     ``sq_j = rnd(mu_j^2, 16)`` for j = 1 to h-1 and ``sq_h = 2^16``
     (24-bit unsigned), and ``var = rnd(rho_0 sq_1 + ... + rho_(h-1) sq_h, 16)``
     (25-bit unsigned). These are the mean and variance of the Gray-labelled
     amplitude with independent bits.
   * ``m_l = (mean_I, mean_Q)`` and ``v_l = max(64, var_I + var_Q)``.
   * Prior weight ``g_l = min(2^40 - 1, rnd(nv_m recip(v_l), b + 1 - nv_e - 2 sh))``,
     b the bit length of ``v_l`` and ``nv_m = 0`` read as 1. It stands for
     ``nv_m 2^(nv_e + 2 sh) / v_l`` in G units per squared lattice step.
   * ``zr_l = sum over a of conj(h[a][l]) y[a]`` on the channel before the
     exponent (35-bit signed, exact) and ``Z_l = rnd(zr_l, 12 - 2 sh)``
     (38-bit signed), which is ``z_l 2^sh`` in chain units.
   * ``Pm_l = rnd(g_l m_l, 28)`` (33-bit signed parts).
   * ``Dg_l = rnd(G[l][l] + g_l, 12)`` (29-bit unsigned).

   The bundle is ``Z_l``, ``Pm_l`` and ``Dg_l`` of every layer and ``a_b``,
   ``p_b`` of every bit.

Chain
   Selection: ``Gc[a][b] = rnd(G[a][b], 12)`` for a <= b (25-bit signed
   parts), and ``Ap[i][j] = Gc[pi[i]][pi[j]]`` when ``pi[i] <= pi[j]``, else
   ``conj(Gc[pi[j]][pi[i]])``. ``Z``, ``Pm``, ``Dg`` and the costs are taken
   by level through ``pi``, and the cost tables ``cI_k``, ``cQ_k`` are
   formed from ``a_b`` and ``p_b`` as in the section on soft input.

   Rows, for k = 0 to L-1 in order. Row i's pivot ``d_i`` has the bit
   length ``b_i`` and the reciprocal ``r_i = recip(d_i)``, and the term of
   row i in a later row is

   ``E_i(x, w) = rnd(sat_w(rnd(conj(N[i][k]) x, b_i - 2)) r_i, 19)``,

   the exact product rounded to 2^(b_i - 2) and saturated to w bits before
   it is scaled. With the rows i < k done:

   * ``T_k = sum_{i<k} re E_i(N[i][k], 28)`` (26-bit signed);
   * ``N[k][j] = Ap[k][j] - sum_{i<k} E_i(N[i][j], 28)`` for j > k
     (26-bit signed parts);
   * ``V_k = Z_k - sum_{i<k} E_i(W_i, 41)`` (39-bit signed parts);
   * for k >= 1, ``alpha_k = max(0, Ap[k][k].re - T_k)`` (24-bit unsigned);
   * for k <= L-2, the pivot ``d_k = max(2^8, Dg_k - T_k)`` (29-bit
     unsigned) and ``W_k = V_k + Pm_k`` (39-bit signed parts).

   This is a square-root-free LDL^H of ``Ap + diag(g)`` over the levels
   below the root, with ``conj(N[i][k]) / d_i`` applied as one product and
   one reciprocal. ``alpha_k`` and ``V_k`` are the Schur complement and
   right-hand side of level k with the levels below eliminated and
   without ``g_k`` and ``g_k m_k``. The pivot floor is QR's zero-diagonal
   threshold of 2^20 G units. The rounded products stay below 2^25 (because
   ``|N[i][k]|^2 <= d_i Ap[k][k]``) and 2^40, and the saturations are there
   for safety.

   Descent, for k = L-1 down to 1:
   ``beta_k = V_k - sum_{j>k} N[k][j] s_j`` (40-bit signed parts, exact).
   The in-phase amplitude ``t_k`` minimizes
   ``alpha_k t^2 - 2 beta_k.re t + 16 cI_k(t)`` (44-bit signed, exact), ties
   to the numerically smaller amplitude, and ``u_k`` minimizes the same with
   ``beta_k.im`` and ``cQ_k``.

Special cases
   * An erased RE gets no work and leaves a zero path.
   * With ZAPR the means and costs are 0 and ``v_l`` is the constellation
     energy (2, 10, 42 or 170 times 2^16). The path is then an MMSE
     decision-feedback descent, which is not the Babai point.
   * A near-certain symbol has ``v_l = 64``, so its weight is 1,024 times
     ``sigma^2 2^(2 sh)`` or the ceiling, and the levels above see it close
     to its mean.
   * ``alpha_k`` can be 0 on a zero-diagonal level, and the choice is then
     set by the linear term and the cost.
   * With every H part at 1 LSB (sh = 15) and full-scale y, ``|Z|`` reaches
     2^36. The widths above hold this case and nothing saturates.

Budget pool
-----------

The pool holds P free nodes and B nodes lent out, with
``P + B <= POOL_MAX`` at all times, and P = POOL_MAX after reset or a write
of POOL_MAX. Descriptors satisfy ``L <= A <= C <= 512``. An RE starts with
its own average budget and draws more from the pool only when it runs short.
Every node past A is a tail node, which can still change the hard decision,
so the pool goes to the REs whose ML point is still open.

* Dispatch of a budgeted RE: the grant is ``g = A``, trimmed to the turns
  that fit before the finish-by time and never below L. When the trimmed
  grant is below A, the rest of A goes to the pool as far as the ceiling
  allows: P becomes ``min(P + A - g, POOL_MAX - B)``.
* Top-up: a searching context asks its engine for a top-up when L >= 2,
  its grant is at least A and below its cap, it has at most 8 nodes of the
  grant left (``g - n <= 8``), and ``g < n + r``, where r is the number of
  whole turns that the context can still take before its finish-by time,
  counted as for the trim at dispatch. It keeps asking until it is served
  or the RE ends. The rule is the same in and out of the tail, so the first
  top-up is asked for from node A - 8 on and the nodes past A are tail
  nodes. The dispatcher serves one request per cycle, engines in turn,
  with ``d = min(32, C - g, n + r - g, P)`` nodes, taking g, n and r as
  they stand in the cycle of the serve. A request with ``P = 0`` waits. The
  d nodes move from P to B and the grant becomes ``g + d``.
* The grant that the dispatcher holds for a context includes every top-up
  served to it. The lent part of an RE is ``g - A`` for that grant, or 0
  when a trimmed grant is below A. A trimmed RE never asks, so no node it
  lends is lost.
* Completion after n nodes: the lent part leaves B, and P becomes
  ``min(P + g - n, POOL_MAX - B)`` with the new B, both with the grant that
  the dispatcher holds. A top-up served during the last turn therefore goes
  back to the pool with the rest.
* A context stops asking in the cycle of its completion, so the dispatcher
  serves no request of it in or after that cycle.
* A completion, a dispatch and a top-up in the same cycle are all applied,
  in that order.
* Unlimited REs get ``g = 2^18 - 1`` and leave the pool alone.

When the top-up comes in time the search goes on without a gap, because it
changes only the limit. The node order never depends on when a top-up came,
so the model replays an RE from the node count and the grant of its last
turn in its status beat.

Finish-by time
--------------

A budgeted RE accepted at time t with cap C must end its search by
``t + 4 C' + 120``. ``C'`` starts as C. Each time ingest starts an allocation
its cap is broadcast, and every RE already accepted, queued or searching,
takes ``C' = min(C', cap)``. Unlimited REs have no finish-by time.

Time is a count of cycles that stops while either output has ``tvalid``
high and ``tready`` low, so a sink stall does not eat the search time of
waiting REs. A stalled cycle still counts when a received vector is taken
in it or in the cycle before. While an output is stalled ingest takes at
most one received vector every second cycle, so REs accepted during a
stall are stamped at least two counts apart, the rate at which the LLR unit
takes completions. Without this, every RE accepted in one stall would share
one finish-by time and reach the LLR unit at once.

Ingest stamps REs on a time base of its own, which stops like the
block's and also while the oldest RE that ingest has not released has its
received vector, or is erased on the input stream, and still lacks a
priori bytes. The same two rules apply to it: such a stopped cycle still
counts when a received vector is taken in it or in the cycle before, and
while ingest's time base is stopped ingest takes at most one received
vector every second cycle. When ingest releases an RE it moves the RE's
stamp onto the block's time base by the cycles in which only ingest's time
base stopped, counted from the RE's acceptance to its release. The REs
queued behind a late decoder are therefore not cut for its delay, while
the REs already released keep their finish-by times, and REs accepted
during the wait stay two counts apart. A soft RE is stamped at its
received vector like any other.
