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

We prove the reorder buffer and the budget pool at full size with SymbiYosys,
by k-induction (smtbmc, Yices). The reorder harness tracks one slot, picked
freely during reset, with its last record. The RAM model is included, the
macro build is not. The pool is proved on the whole dispatcher against a
reference step written from the Budget pool section of the algorithm note.
Credits are matched to loads by count and borrowed sum only, which admits
more orders than the LLR unit gives. The proof assumes POOL_MAX changes only
with its reload pulse. Its checker twin ``a_max_idle`` requires only that
nothing is in flight, because the unit testbench changes it a cycle early.

Every ``a_`` property and assumption is also a concurrent assertion of the
same name in the bound checker. Assertions named ``h_`` are induction
invariants.

======== ===== =========== ===== ================
unit     task  method      depth result
======== ===== =========== ===== ================
rob      prove k-induction 4     pass
rob      cover bmc         12    4 of 4 reached
dispatch prove k-induction 10    pass
dispatch cover bmc         16    7 of 7 reached
======== ===== =========== ===== ================

``make formal`` also plants four faults in copies, and each must fail: a read
clash compared with ``!=`` (``a_write_wins_bank``), a free that clears every
slot (``a_owner``), borrowing sized before the credit (``a_grant_first``) and
a borrowed part not added to B (``a_lent_sum``). The trim limit beyond its
bounds L and C, the cap table and the choice of engine are left to
simulation.
