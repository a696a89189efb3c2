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
* Minimum residual: specified in the architecture note, not built yet; a
  descriptor that selects it is refused.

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
  ``RCLIP = min(2^32 - 1, (clip * nv_m * 2^(nv_e + 2 sh)) >> (16 + F))``.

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

A level's children are enumerated by columns. Column i (0 to P-1) is the
in-phase amplitude ``ZI[i]``, and holds a count ``c_i`` of the quadrature
amplitudes it has given out, in ZQ order. Its head is
``(ZI[i], ZQ[c_i])`` with increment ``AZ[i] + BZ[c_i]`` (saturated).

* The first child is ``(ZI[0], ZQ[0])``, the two slices, and sets
  ``c_0 = 1``.
* Each next child is the head with the smallest increment over the columns
  with ``c_i < P``, ties to the smallest i, and its column's count goes up
  by one.
* After ``P^2`` children the level is exhausted.

Search state
------------

Per RE the engine keeps:

* the path: for each level k above the pending node, the chosen symbol
  ``s_k``, its partial distance ``PED_k`` and the level's enumeration state;
* the pending node: its level k, and either a child (symbol, partial
  distance) or "none" when the level is exhausted;
* ``D`` (ML distance, starts at DMAX), the ML bits ``m`` (one per coded bit
  of the RE, start at 0) and the counter distances ``lam[b]`` (start at
  DMAX), for up to 32 bits;
* the node count n and the node limit g.

Bits are indexed by level: bit q of the symbol at level k is coded bit
``k Qm + q``.

The radius for a pending node at level k is

   ``rad_k = max over relevant bits b of lam'[b]``, with
   ``lam'[b] = min(lam[b], D + RCLIP)`` (saturated) in fixed clipping and
   ``lam'[b] = lam[b]`` in radius mode none.

A bit is relevant when it belongs to a level at or below k, or when it
belongs to a level above k and the path's bit differs from ``m[b]``. The
engine builds no maximum. It compares the partial distance with every
relevant ``lam'[b]`` in parallel, and a node passes when it is below any of
them.

Initial state
-------------

Rotation's first descent gives the path for levels L-1 to 1 (each level with
its first child taken) and the pending node at level 0, the slice, with
``PED_0``. The descent counts ``L - 1`` nodes, so the search starts with
``n = L - 1``.

Turns
-----

Every turn handles the pending node, counts one node (``n = n + 1``) and
applies exactly one of these rules:

Fail
   The pending node is "none", or its partial distance is not below
   ``rad_k``. The level is abandoned, because later children of the same
   parent have no smaller increment and face the same radius. If k = L-1 the
   tree is exhausted. Otherwise the pending node becomes the next child at
   level k+1, with partial distance ``PED_{k+2} + DI`` (``PED_L = 0``).

Descend
   The node passes and k > 0. It joins the path as ``s_k`` with ``PED_k``.
   ``e_{k-1} = yh[k-1] - sum_{j>=k} R[k-1][j] s_j`` is formed, level k-1's
   enumeration starts, and the pending node is its first child.

Leaf
   The node passes and k = 0. The leaf update below runs. If L = 1 the tree
   is exhausted. Otherwise the pending node becomes the next child at
   level 1. The leaf's siblings are never visited.

The first turn of every RE is the leaf of the first descent, which always
passes, even when its partial distance has saturated at DMAX.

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

New ML point (``d < D``, strict)
   For every bit with ``xb[b] != m[b]``, ``lam[b] = D``. Then ``m = xb`` and
   ``D = d``. Then for every level-0 bit q, ``lam[q] = min(lam[q], dc[q])``.

Otherwise (``d >= D``)
   For every bit with ``xb[b] != m[b]``, ``lam[b] = min(lam[b], d)``. For
   every level-0 bit q with ``xb[q] == m[q]``,
   ``lam[q] = min(lam[q], dc[q])``.

Ending
------

The search ends after the turn that

* exhausts the tree (status: complete);
* makes n equal to the grant g (budget exhaustion, and also cap limit when g
  equals the descriptor's cap);
* makes n equal to ``2^18 - 1`` in unlimited mode (node limit, an error);

or at the finish-by time (cut). When a turn both exhausts the tree and
reaches g, the RE is complete. The node order depends only on the RE's inputs,
so the model, given the node count from the status stream, reproduces every
RE, and predicts the count itself when the RE is complete.

LLRs
----

For every coded bit b, with ``lam'[b]`` as above:

* If ``lam[b] = DMAX`` (never reached), the magnitude is the clip level.
* Otherwise ``delta = lam'[b] - D`` and
  ``mag = min(clip, (delta * INVN + 2^(LSH-1)) >> LSH)`` for ``LSH >= 1``,
  or ``mag = clip`` if ``LSH < 1`` and ``delta > 0``. When ``delta > 0`` and
  the rounded value is 0, ``mag = 1``. ``delta = 0`` gives 0.
* The LLR is ``+mag`` when ``m[b] = 0`` and ``-mag`` when ``m[b] = 1``.

LLR is ln P(b=0)/P(b=1) with F fraction bits, so ``delta`` stands for
``delta 2^(16 - 2 sh) / sigma^2`` in natural units. Erased REs leave all
zeros. A zero LLR of a searched RE is an exact tie.

The bits leave in original layer order, layer ``l = pi[k]`` giving bits
``k Qm`` to ``k Qm + Qm - 1`` in the order b0 first.

Budget pool
-----------

The pool holds P free nodes and B nodes lent out, with
``P + B <= POOL_MAX`` at all times, and P = POOL_MAX after reset or a write
of POOL_MAX. Descriptors satisfy ``L <= A <= C <= 512``. An RE starts with
its own average budget and draws more from the pool only when it runs short,
so the pool goes to the REs that need it.

* Dispatch of a budgeted RE: the grant is ``g = A``, trimmed to the turns
  that fit before the finish-by time and never below L.
* Top-up: a searching context whose grant is at least A and below its cap,
  and that has at most 8 nodes of it left, asks its engine for a top-up, and keeps asking
  until it is served or the RE ends. The dispatcher serves one request per
  cycle, engines in turn, with ``d = min(32, C - g, P)`` nodes. A request
  with ``P = 0`` waits. The d nodes move from P to B and the grant becomes
  ``g + d``. The lent part of an RE is ``g - A`` for its final grant, or 0 when a trimmed
  grant is below A. A trimmed RE never asks, so no node it lends is lost.
* Completion after n nodes: the lent part leaves B, and P becomes
  ``min(P + g - n, POOL_MAX - B)`` with the new B.
* A completion, a dispatch and a top-up in the same cycle are all applied,
  in that order.
* Unlimited REs get ``g = 2^18 - 1`` and leave the pool alone.

When the top-up comes in time the search goes on without a gap, because it
changes only the limit. The node order never depends on when a top-up came,
so the model replays an RE from the node count and final grant in its status
beat.

Finish-by time
--------------

A budgeted RE accepted at time t with cap C must end its search by
``t + 4 C' + 128``. ``C'`` starts as C. Each time ingest starts an allocation
its cap is broadcast, and every RE already accepted, queued or searching,
takes ``C' = min(C', cap)``. Time is a free-running count of cycles that
stops while either output has ``tvalid`` high and ``tready`` low, so a sink
stall does not eat the search time of waiting REs. Unlimited REs have no
finish-by time.
