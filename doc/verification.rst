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

We prove the reorder buffer and the budget pool at full size with
SymbiYosys, by k-induction (smtbmc, Yices). The reorder harness tracks one
slot, picked freely during reset, with its last record. The pool is proved on
the whole dispatcher against a reference step taken from the Budget pool
section of the algorithm note. That step applies a completion, a dispatch
that lends nothing, and a top-up of ``min(32, need, P)``, in that order.

Credits are matched to loads by count and lent sum only. Top-up requests and
needs are free every cycle, so a request may be held, changed or withdrawn at
any time. We assume that a need is 1 to 32 and that an asking engine holds an
RE that is not credited in the same cycle. A need is not tied to its RE's
cap, which enters only as a credit grant of at most 512. POOL_MAX changes only
with its reload pulse, and the checker twin ``a_max_idle`` requires only that
nothing is in flight.

Every ``a_`` property and assumption is also a concurrent assertion of the
same name in the bound checker, so simulation runs it too. Properties named
``h_`` are induction invariants.

======== ===== =========== ===== ================
unit     task  method      depth result
======== ===== =========== ===== ================
rob      prove k-induction 4     pass
rob      cover bmc         12    4 of 4 reached
dispatch prove k-induction 10    pass
dispatch cover bmc         30    10 of 10 reached
======== ===== =========== ===== ================

``make formal`` also plants nine faults in copies of the RTL, and each must
fail: a read clash compared with ``!=``, a free that clears every slot, a
top-up that leaves P unchanged, a top-up sized before the credit, a top-up
from an empty pool, two engines served at once, a dispatch that grants the
cap, a completion that keeps B and a credit clamp that ignores B. The dispatch
faults run with a base case of depth 26, because a 512-node pool empties only
after 16 top-ups. The trim limit beyond L and C, the cap table and the order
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
from a fixed seed across the units, half in control logic. Each is applied
to a copy of the tree and run against the test named in its row. These are
deliberate test bugs and never touch the product. A survivor gets a new
test, or is proved equivalent with eqy (``equivalent.txt``), or is waived
with its reason (``waived.txt``, at most two).

* M10 survived the first run and is now caught by the small-RE stall tests
  of ``test_flow.py``.
* M25 is proved equivalent: the extra loop pass writes past the end of an
  array, which is ignored.
* M31 is waived. The remainder of the reciprocal estimate is never zero,
  because no diagonal divides the numerator exactly except a power of two,
  whose estimate is one low and corrected up, so the changed compare never
  acts. eqy did not decide the unit.
* M20 left the table because it does not elaborate.

Random start state
------------------

The simulator starts every flop of ``hsd_top`` from a random state. A flop
whose reset is already low at that point sees no falling edge and clears at
the first clock edge, which silicon does at once. The reset checks of the bound
checkers therefore start at the second clock edge of every reset, and the
testbench's own reset monitor skips the first edge of the power-up reset
only.
