Verification
============

The block is verified against one transaction-level reference model,
``dv/model/hsd_model.py``, written from the interface specification and the
detection algorithm note. Expected values come from the model, or for the
floating-point targets from its exhaustive max-log mode, never from the RTL.
Every test is self-checking and runs from a fixed seed. The simulator runs
every flop of ``hsd_top`` from a random start state in the top-level tests,
and the bound checkers in ``dv/chk`` run in every simulation. A failed
assertion fails the run even when cocotb reports the test as passed, because
the results check also reads the simulator's exit status.

Targets
-------

============ ===================================================== ===============================
target       what it runs                                          how it fails
============ ===================================================== ===============================
``test``     model self-tests, unit testbenches, top-level tests   any failure not listed as known
``measure``  the requirements' figures (``HSD_FULL=1`` full size)  any target missed
``formal``   SymbiYosys proofs of the reorder buffer and the pool  a proof that does not pass
``coverage`` the same cocotb tests on Verilator with coverage      below 90% lines or branches
``mutants``  planted faults on copies of the RTL                   a mutant that survives
``pnr``      layout of every unit at both corners, and its proof   a missed figure or proof, an
                                                                   unread report
``gate``     the reset and smoke tests on the synthesized block    any failure, listed or not
============ ===================================================== ===============================

Tests listed in ``dv/known_failures.txt`` fail without failing ``make test``.
Each of them is also in the README's known issues.

Unit testbenches
----------------

Every unit has its own cocotb testbench in ``dv/unit``. The QR, rotation,
engine and LLR testbenches compare every output bit for bit with the model,
and the engine testbench compares node counts, ML bits and all counter
distances of every RE. The others check their unit against rules written from
the interface specification. The top-level tests are described in the test
plan.

Formal proofs
-------------

We prove the reorder buffer and the budget pool with SymbiYosys, by
k-induction (smtbmc, Yices). The reorder buffer is proved at full size. Its
harness tracks one slot, picked freely during reset, with its last record.
The pool is proved on the whole dispatcher at full width against a reference
step taken from the Budget pool section of the algorithm note. That step
applies a completion, a dispatch that lends nothing and gives the rest of A
of a trimmed grant to P, and a top-up of ``min(32, need, P)``, in that order.

Credits are matched to loads by count and lent sum only. Top-up requests and
needs are free every cycle, so a request may be held, changed or withdrawn at
any time. We assume that a need is 1 to 32 and that an asking engine holds an
RE that is not credited in the same cycle. POOL_MAX changes only with its
reload pulse, and the checker twin ``a_max_idle`` requires only that nothing
is in flight.

The harness lets POOL_MAX take any value from 64 to 4,095, below the
register's lower limit of 512, while descriptors keep caps up to 512 and
top-ups stay at 32 nodes. A pool of 64 empties after two top-ups, so the
faults that show only on a nearly empty pool are found within the proof
depth. A pool of 512 empties only after 16 top-ups, which takes a base case
of more than 20 steps. The dispatcher has no width or constant that assumes
a ceiling of 512 or more, and the proof covers every legal ceiling as well.
The register's range itself is a check of allocation control, made in
simulation by ``regs.test_pool_max_write``. Simulation also runs the pool at
512 in the dispatcher testbench and at 1,024 and 4,095 in the top-level
tests, with the checker twins on.

The harness also tracks one budgeted RE, picked freely at its load, with its
engine, A, C and grant g. While it lives its engine may ask for it when
``A <= g < C``, with the need that an engine gives, ``min(32, C - g)``, and its
credit carries its final grant. Every top-up served to it is added to g, and
``a_topup_cap`` requires ``g + d <= C``. The other requests keep free needs,
so the tracked RE stands for every RE.

Every ``a_`` property and assumption is also a concurrent assertion of the
same name in the bound checker, so simulation runs it too. The tracked RE is
the exception, because the dispatcher's ports do not say which context asks.
Its assumptions and ``a_topup_cap`` have no twin in the dispatcher checker,
which holds every top-up to the need of its engine instead
(``a_topup_within_need``, also proved). In simulation the engine checker
keeps every context's grant within its cap, and the dispatcher testbench
checks every top-up against the cap of the RE that asked. Properties named
``h_`` are induction invariants.

======== ===== =========== ===== ======================== ================
unit     task  method      depth size                     result
======== ===== =========== ===== ======================== ================
rob      prove k-induction 4     full                     pass
rob      cover bmc         12    full                     4 of 4 reached
dispatch prove k-induction 10    POOL_MAX 64 to 4,095     pass
dispatch cover bmc         30    POOL_MAX 64 to 4,095     15 of 15 reached
======== ===== =========== ===== ======================== ================

``make formal`` also plants eleven faults in copies of the RTL, and each
must fail: a read clash compared with ``!=``, a free that clears every slot,
a top-up that leaves P unchanged, a top-up sized before the completion and
the dispatch, a top-up from an empty pool, two engines served at once, a
dispatch that grants the cap, a completion that keeps B, a credit clamp that
ignores B, a trimmed dispatch that gives nothing to P, and a top-up of 32
whatever the need. Each fault runs with the depth of its proof and counts
as caught only when the base case finds a trace from reset, because a failed
induction step alone may start from an unreachable state. Every one fails
within nine steps. The trim limit beyond L and C, the cap table and the order
in which engines are served are left to simulation.

Coverage
--------

We measure coverage with Verilator, because the simulator counts none.
``make coverage`` runs every unit module and every top-level module except
``test_measure`` on Verilator, with assertions on and random initial state,
and merges the data.

* A line is hit when any point spanning it was hit, in any instance and run.
* Branches are the points Verilator marks as branches and the line points
  whose comment names an arm (``if``, ``elsif``, ``else``, ``case``).
* The totals must reach 90% and every cover property must be hit.
* An exclusion in ``dv/coverage/exclusions.txt`` gives the file, the line
  text and the reason. An exclusion that matches no line fails the run.
* A synchronized reset that starts low makes no edge in Verilator, so the
  top-level assertions are held off until the first reset ends.
* Verilator never counts an arm whose body is a ``return`` inside a
  function. Such arms stay counted as missed.

The last run measured 98.8% of lines and 98.1% of branches.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults, drawn with ``shuf``
from a fixed seed across the units, 16 in control logic and 14 in data. Each
is applied to a copy of the tree and run against the test named in its row.
These are deliberate test bugs and never touch the product. A survivor gets a
new test, or is proved equivalent with eqy (``equivalent.txt``), or is waived
with its reason (``waived.txt``, at most two).

A row leaves the table only when it does not build or its line is gone.

* M20 left because it does not elaborate. The loop bound it widens indexes
  past the end of an array.
* M01 left because its line is gone from the engine. M31 and M32 were drawn
  in the places of M01 and M20.
* The rework of the engine and the QR removed or rewrote the lines of M03,
  M08, M16, M23, M25, M26 and M28, so these rows left. M25 was the one row
  proved equivalent, and it is no longer in ``equivalent.txt``.
* M33 to M40 were drawn after the rework with the same seed.
* A later timing change to QR's order tree rewrote the line of M36, so it
  left too.

Every row builds. The run before M36 left killed 30 of 31 rows and left
M31, which is waived, and it took 88 s of wall time on eight cores. The rows
that have survived a run are these.

===== ========== ===============================================================
row   unit       outcome
===== ========== ===============================================================
M10   egress     killed by the small-RE stall tests of ``test_flow.py``
M11   engine     killed by ``reset_in_mid_search`` in ``test_engine.py``
M31   qr         waived
===== ========== ===============================================================

M11 inverts the reset branch of the engine's stage-2 flops, so no context
advances after reset. The engine testbench then waited for a free context
without a bound, so the mutant hung until the 900 s wall-clock limit, which
is no kill. The wait is now bounded by the longest RE a context can hold. ``reset_in_mid_search`` runs first in the module. It resets the engine
with four REs in mid-search and offers a new load in the first cycle after
reset. The four new REs must then match the model within 2,000 cycles, and
none of the dropped REs may complete.

M31 is waived. The remainder of the reciprocal estimate is never zero,
because no diagonal divides the numerator exactly except a power of two,
whose estimate is one low and corrected up, so the changed compare never
acts. eqy did not decide the unit.

Random start state
------------------

The simulator starts every flop of ``hsd_top`` from a random state. A flop
whose reset is already low at that point sees no falling edge and clears at
the first clock edge, which silicon does at once. The reset checks of the bound
checkers therefore start at the second clock edge of every reset, and the
testbench's own reset monitor skips the first edge of the power-up reset
only.

Gate level
----------

``make gate`` runs ``test_reset_x`` and ``test_smoke`` on a synthesized
netlist of the block in the simulator, from unknown values and with the
kit's cell models. The memory macros have no function in their libraries,
so ``dv/gate`` gives each one the behaviour of the RAM wrapper it stands
for. The full block takes more memory than a machine has in the simulator,
so the netlist is a build with two engines (``ENGINES=2`` on ``hsd_top``).

``test_reset_x`` holds ``rst_n`` low for four cycles, checks that ready,
``pready`` and both ``tvalid`` are low in reset and until the block has left
it, and that every control output (ready, valid, ``tlast``, ``irq``,
``pready`` and ``pslverr``) is known for 64 cycles after that. It runs on
the RTL too, also from unknown values, with ``make rtl-reset_x``.
