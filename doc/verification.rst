Verification
============

The block is verified against one transaction-level reference model,
``dv/model/hsd_model.py``, written from the interface specification and the
detection algorithm note. Expected values come from the model, or for the
floating-point targets from its exhaustive max-log mode. One exception is
listed in the README's known issues: the scoreboard replays an RE that ended
on its grant or was cut at the design's own node count. Every test runs
from a fixed seed. The simulator runs
every flop of ``hsd_top`` from a random start state in the top-level tests,
and the bound checkers in ``dv/chk`` run in every simulation. A failed
assertion fails the run even when cocotb reports the test as passed, because
the results check also reads the simulator's exit status.

Targets
-------

============ ===================================================== ===============================
target       what it runs                                          how it fails
============ ===================================================== ===============================
``lint``     Verilator ``-Wall`` and slang on the build with the   any warning or error, apart
             behavioural RAMs and on the build with the macros,    from the waivers with reasons
             and Verible's format of every RTL file                in ``lint/verilator.vlt``, or an
                                                                   RTL file out of format
``elab``     synthesis reads ``hsd_top`` with its chip rules       a latch, a combinational loop,
                                                                   an undriven or multiply driven
                                                                   net
``test``     model self-tests, unit testbenches, top-level tests   any failure not listed as known
``measure``  the requirements' figures (``HSD_FULL=1`` full size)  any target missed whose test is
                                                                   not listed as known
``formal``   SymbiYosys proofs of the reorder buffer, the pool,    a proof that does not pass
             the tail rule's tests, the completion arbiter and
             the look-ahead unit's order
``coverage`` the same cocotb tests on Verilator with coverage      below 90% lines or branches
``mutants``  planted faults on copies of the RTL                   a mutant that survives
``pnr``      layout of every unit at both corners, and its proof   a missed figure or proof, an
                                                                   unread report
``gate``     the reset and smoke tests on a synthesized build of   any failure, listed or not
             the block with two engines
============ ===================================================== ===============================

Tests listed in ``dv/known_failures.txt`` fail without failing ``make test``
(Known failures, below).

CI
--

CI (``.ci/run``) installs its packages and runs ``elab``, ``test``,
``mutants`` and ``coverage`` in turn, with ``lint`` and ``formal`` beside
them, and every step gets one job per core that the run is given. Lint and
the proofs run beside the others because their time goes to a few long
serial processes, the two Verilator runs and the pool's ``total`` proof.
Simulations, proofs, mutants and coverage runs start longest first. A failed
step does not stop the others, and the run fails at the end if any step
failed. Every step prints its wall time, and the run ends with the processor
time of all steps.

We aim for CI within 30 minutes on eight cores, well clear of 120 minutes
on two. We ran it twice in a fresh clone, as root with an empty
``HOME``, on an eight-core machine shared with other work.

* Two cores, at commit 326cc64, pinned with ``taskset -c 0,1``. That commit
  still ran the steps one after another, and its mutants and coverage ran
  eight jobs at once, because the core count they read ignored the pinning.
  Other work ran on every core of the machine throughout (load average 12 to
  37), so the run had less than its two cores.
* Eight cores, at commit 6764e1e, with the schedule above. Other work on the
  machine was light, one to three running processes besides the run.

=========== ============= ===============
step        two cores (s) eight cores (s)
=========== ============= ===============
install     30            30
lint        159           225, beside
elab        2             5
test        1,076         527
formal      1,394         1,488, beside
mutants     303           154
coverage    2,097         1,004
whole run   5,061         1,720
=========== ============= ===============

The two-core run took 84 minutes and the eight-core run 28 minutes 40 s. The
steps of the eight-core run used 138 minutes of processor time, so two idle
cores need at least 69 minutes for the same work. On eight cores the path
that sets the time is the test step, which waits for ``test_reduced_throughput``
(about 420 s on its own), then the mutants, about as long as the whole engine
testbench that the waived M60 runs, then coverage, which waits for its top-level build
(230 s) and the soak module on Verilator (769 s). The proofs took 25 minutes
beside these, most of it in the ``total`` task.

Three later runs on eight cores are recorded, none with a two-core run
beside it.

* At commit 7a3e7f0, the RTL before soft input, with the latency tests, the
  soak on three seeds and the arbiter's proof added, CI passed in 1,732 s
  (28 minutes 52 s), with test 635 s, mutants 137 s, coverage 921 s, lint
  213 s and formal 1,464 s beside, while the machine was otherwise nearly
  idle.
* With soft input, in the run recorded at commit 8c67639, before ingest's
  admission at QR's rate and egress's hold from the first byte, ``.ci/run``
  in a fresh clone with an empty ``HOME`` took 3,053 s (51 minutes), with test
  1,196 s, mutants 207 s and coverage 1,610 s, and formal 754 s beside, with
  other runs on the machine. The steps used 215 minutes of processor time,
  so two idle cores need at least 108 minutes, within the limit of 120 but
  with little room. That run failed on two points that were fixed after it:
  the line of mutant M54 was gone, and the bound unit's proof had new inputs
  that its harness left undriven.

* On the final RTL (commit 4efeb42), with both changes, the smallest-cap
  latency tests and the soft gap tests, ``.ci/run`` in a fresh clone with an
  empty ``HOME`` passed in 1,729 s (29 minutes), with test 701 s, mutants
  112 s and coverage 887 s, and lint 275 s and formal 567 s beside. The
  steps used 133 minutes of processor time, so two idle cores need at least
  67 minutes. A run at commit 4c34dab a little earlier took 1,839 s.
* On the block with the look-ahead unit (commit 881f30c), ``.ci/run`` in a
  fresh clone with an empty ``HOME`` passed in 1,793 s (29 minutes 53 s),
  with test 786 s, mutants 109 s and coverage 872 s, and lint 305 s and
  formal 815 s beside, while a full-size soak ran on the same machine for
  its first 7 minutes. ``make test`` gave 655 passed and none failed, the
  mutants 87 of 87 as expected, every formal task and all 34 planted faults
  as expected, and coverage 99.0% of lines and 98.8% of branches with all
  104 cover points hit. The steps used 163 minutes of processor time, so
  two idle cores need at least 82 minutes.
* On the final RTL with ingest's mend for a drop that reaches the end of an
  allocation (commit 88d586b), ``.ci/run`` in a fresh clone with an empty
  ``HOME`` passed in 2,136 s (35 minutes 36 s), with test 872 s, mutants
  91 s and coverage 1,147 s, and lint 309 s and formal 832 s beside, on an
  otherwise idle machine. ``make test`` gave 659 passed and none failed, the
  mutants 87 of 87 as expected, every formal task and all 34 planted faults
  as expected, and coverage 99.0% of lines and 98.7% of branches with all
  105 cover points hit. The steps used 194 minutes of processor time, so
  two idle cores need at least 97 minutes.

Unit testbenches
----------------

Every unit has its own cocotb testbench in ``dv/unit``. The QR, rotation,
engine and LLR testbenches compare every output bit for bit with the model,
and the engine testbench compares node counts, ML bits and all counter
distances of every RE. The others check their unit against rules written from
the interface specification. The top-level tests are described in the test
plan.

Each test named in the design review asserts that its case arose, so a
change that stops the case from arising fails the test (test plan). We read
the case off the ports, the status beats and the counters where they show
it. Two cases show on no port, and their tests read internal nets by
hierarchy:

* ``test_dr6_erased_groups_free_entries`` counts the R store entries that QR
  writes and the dispatcher frees (``qr_rstore_valid``,
  ``dispatch_rstore_release``).
* ``test_topup_at_completion`` reads each engine's top-up unit and compares
  the grant with every top-up against the grant of the turn that ends the
  search.

The LLR testbench counts the grants in which an older offer overtakes the
oldest offer of the cycle before, and ``oldest_first_random`` requires
some. The engine testbench counts grants in the cycle after a read-out, and
``completion_backpressure`` requires some.

The look-ahead testbench drives the unit as QR, ingest and rotation do and
compares every path with the model's look-ahead descent
(``dv/model/hsd_lookahead.py``). It checks the record limit in every cycle
from the takes and closes that it has driven, and its tests are listed in
the test plan (Look-ahead unit).

On the first RTL of the unit with the bit-true chain, ``random_paths`` and
``zero_diagonal`` failed on seven of seeds 1 to 8, with one to eight paths in
a run that differed from the model. Nearly all of them had two equal channel
columns and a curvature of zero or nearly zero at the level that differed,
one a near tie at the root of a full-rank channel and one every prior weight
saturated. Those 34 REs are kept as ``earlier_mismatches``. The chain was
then brought in line with the model, and on the RTL with the fused row terms
all 14 tests pass on seeds 1 to 12 (``make unit-lookahead SEED=N``) with no
assertion failing in the unit's checkers. An RE leaves the unit 38 cycles
after it is taken when its order is already written.

The ingest testbench follows the time base and ``s_axis_tready`` cycle by
cycle while a received vector is due. The stall and the budget hold are driven
by the test, as random runs or as fixed patterns, and the expected time
stamps and admission cycles are computed from the stall and hold rules of the
interface specification. The testbench counts the groups that ingest hands to
QR and that QR takes, so the first RE of a group is checked against the
group rule in the same way, and a channel column is never held back. QR's
ready is random in most tests, and ``group_waits_for_qr`` drives it as QR
does, 16 cycles after each take. In that test rank-1 groups of 4 arrive in
five beats, and each group's first RE must be taken after QR took the group
ahead and at most 15 cycles before QR takes its own group. The allocation
control testbench checks the budget hold in every cycle against the
unlimited allocations that it has taken and not yet completed.

The group rule leaves at most one group in front of QR, so ingest stages the
columns of two groups, one waiting for QR and one being written, where it
had four slots before. The ingest checker follows this in every simulation.
``admission_ahead_exact`` includes the group rule, ``group_first_after_qr``
requires that no group waits for QR when a group's first RE is taken, and
``columns_bound`` allows one waiting group. ``group_wait_cover`` is hit when a
first RE is held by the group rule alone.

A drop after a misordered beat that erases the allocation's last RE keeps
the allocation open. ``drop_to_allocation_end`` sends the surplus beats of a
broken last symbol with nothing pending, with the next descriptor pending,
with ENABLE at 0 and across a reset, and expects ``s_axis_tready`` to equal
ENABLE throughout and one MISORDER per unflagged beat. The checker asserts
the same in every simulation, and that a flagged beat is the only way out
of that state.

The egress testbench checks the partial-beat hold against its own packing
model, written from the LLR stream rules of the interface specification, in
which a beat leaves when full, at the end of its allocation or 16 cycles
after its first byte was staged. In ``hold_counts_from_first_byte`` QPSK REs
are written 15 cycles apart, so each RE joins the beat of the one before.
With the sink ready, the beat sizes must match the model and every beat must
leave 16 to 24 cycles after the write of its first RE. The sink is then held
for six REs, and the beat whose hold runs out while another waits at the
port must take no further RE and must leave in the cycle after that beat.
The egress checker's ``a_partial_hold`` fails when a partial beat stays
staged for 16 cycles in a row in which the LLR sink could take a beat. Before
the hold counted from the first byte, the two top-level partial-hold tests
failed, with the pilot's LLRs leaving 251 cycles (group 12) and 206 cycles
(group 4) after its beat against a bound of 204.

The look-ahead datapath has a testbench of its own (``unit-lookahead_core``)
beside the unit's, with the intake and the chain side by side and driven
apart, one RE every 2 cycles or with gaps. Expected values come from
``hsd_lookahead.intake`` and ``hsd_lookahead.chain`` of the model. Every
bundle is compared field by field for the RE's L layers and all 32 bits, and
every path with its sequence number, each after exactly the latency of the
package. Because a path hides a wrong LSB in most cases, the testbench also
compares ``alpha_k`` and ``V_k`` of every level below L with the model's in
the cycle in which row k starts. The layers at and above L, the entries of G
below the diagonal and the order's levels at and above L carry random values
that must not matter. The cases are random REs at every L and modulation,
ZAPR with junk bytes, full-scale ``z 2^sh`` at sh = 15 (the test requires
that the model reaches 2^36), near-certain and zero a priori, zero columns
and a zero channel, which must take at least one pivot to its floor, tokens
between searched REs, the intake's bundles passed straight into the chain,
and a reset with both pipelines full followed by REs from the first cycle
after it. Bound checkers assert the rate, the exact latency, that nothing
leaves in the latency after a reset, and that a delay buffer never
overwrites an entry it still holds.

The engine testbench replays every budgeted RE with its average budget A, so
the model searches its tail past node A as the engine does, and checks TAIL,
the grant held with every top-up and the grant of the last turn, which leaves
out a top-up served while that turn was in flight. Its tests of the switch
cover A = L, every radius code, and a switch while a top-up asked for before
it is in flight.

The engine testbench also checks the node count of every RE cut at its
finish-by time against the turns that the time leaves, apart from the
model's replay. The contexts take turns in the rotation and phase that the
architecture note gives (Data path). The first turn after the load cycle
starts the RE, its L - 1 set-up turns count no nodes while the count starts
at L - 1, and the first turn that starts at or after the finish-by time is
the cut. The tests also cut REs after a reset in mid-search, where the
rotation and the time base start again. The engine's checker holds its
registered copy of the time base equal to the time base in every cycle out
of reset. The QR testbench fails a group that leaves earlier or later than
the later of its pilot beat plus its mode's latency and two cycles after the
group ahead.

The LLR testbench stands in for the engines and the dispatcher on the
request and grant interface. Each engine offers the oldest of up to four held
records, takes new records at random times and out of age order, and drives
its granted record in the next cycle, with a stale record on every other
engine's port. Every grant is checked against the testbench's own choice,
which is nothing in the cycle after a grant and otherwise the oldest offer of
the cycle before, the lowest requester on equal ages. Directed tests hold
records in every engine at once across the wrap of the age, where the records
must leave in age order, and offer equal ages from several requesters. The
engine testbench grants the engine's offer at random, never in two cycles in
a row, and checks that each grant reads the oldest record written before its
cycle and that the offer showed that record's age.

Deliberate test bugs were planted on copies of the RTL to show these
checks, never in the product.

* An arbiter that ranks by requester number alone fails five of the seven LLR
  tests, and one that gives equal ages to the higher requester fails
  ``equal_ages``. Equal ages never meet in the block, because every RE in
  flight holds its own reorder slot.
* An engine that offers its youngest held record, or its highest held
  context, fails five engine tests on the order check. One that registers
  its offer from the held state before the cycle's grant fails the engine
  checker's ``offer_held`` and ``offer_moves_older``.

* A cut one turn early: the engine's lateness test compares the time with the
  finish-by time less four cycles, so every cut RE ends one node short. The
  engine testbench fails ``finish_by_cut``, ``finish_by_cut_after_reset``,
  ``cap_broadcast`` and ``topups_near_finish_by``, each on the direct count
  ("nodes at the cut seen 36, model 37"), so the fault fails every run.
* A QR group leaving early. Three faults were tried, and none of them moved
  a group earlier with its data intact, because QR loads its output register
  in the step where the group's results are ready. A minimum-residual or
  fixed-order due time one cycle early gives groups that differ from the
  model, and the data check fails first. An output spacing of one cycle
  instead of two stalls the output register and makes later groups leave
  late, which the timing check fails (``test_rate_all_modes``, "left 99
  cycles from its pilot, rule allows 97"). The early branch of the timing
  check was therefore not shown on an RTL fault. It was seen to fail when its
  expected time was moved by one.

* The stall rule left out of ingest's admission. The ingest testbench fails
  seven tests on ``s_axis_tready``, among them ``stall_spaces_time_stamps``,
  ``stall_alternating`` and ``random_stall_and_hold``.
* The time base without the stalled cycle after a take. The same testbench
  fails seven tests on the time base.
* The budget hold ignored by ingest. ``budget_hold_admission`` and
  ``random_stall_and_hold`` fail on ``s_axis_tready``.
* The group rule left out of ingest's admission, with four column slots as
  before the rule. ``random_backpressure`` and ``group_waits_for_qr`` fail on
  ``s_axis_tready``.

Each check was also seen to fail on its own when its expected value was
moved by one (every cut RE of ``finish_by_cut`` and ``cap_broadcast``, and
every group of ``test_directed`` and ``test_rate``).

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
is in flight. Egress frees a reorder slot only when some RE that holds one
has left the dispatcher and, if budgeted, has been credited, so the REs out
are at most the 512 slots. An engine frees a context when it hands the
finished RE to its completion buffer, before the LLR unit takes it and
sends the credit, so the REs out are not bounded by the 64 contexts.

POOL_MAX takes any value of the register's range, 512 to 4,095, from the
first cycle on. The range holds the reset value of 1,024 and every value that
a write can leave, and no descriptor cap is above 512, so no RE's cap is above
the ceiling. The checker twin ``a_max_range`` holds the port to the same
range in simulation. A pool of 512 nodes empties only after 16 top-ups, 22
steps from reset, which the cover run reaches (``c_topup_wait``). The
register's own checks, its range and a write only when idle, are made in
simulation by ``regs.test_pool_max_write``. Simulation also runs the pool at
512 in the dispatcher testbench and at 1,024 and 4,095 in the top-level
tests, with the checker twins on.

The harness also tracks one budgeted RE, picked freely at its load, with its
engine, A, C and grant g. While it lives its engine may ask for it when
``A <= g < C``, with the need that an engine gives, ``min(32, C - g)``, and its
credit carries its final grant. Every top-up served to it is added to g, and
``a_topup_cap`` requires ``g + d <= C``. The other requests keep free needs,
so the tracked RE stands for every RE.

The harness also counts the pool's shortfall S, the nodes that P + B lacks
of POOL_MAX, from the events that it sees. A completion adds
``n - min(g, A)`` with the grant that the dispatcher holds, a trimmed dispatch
takes ``A - g`` off, and S never goes below 0, because the clamp at the
ceiling drops what would lift P + B above POOL_MAX. Reset and a reload clear
it. ``a_pool_total`` requires ``P + B + S = POOL_MAX`` in every cycle, and
``a_pool_idle`` requires ``B = 0`` and ``P = POOL_MAX - S`` once nothing is
in flight. Over the terms c_1 to c_m of the events since the last reload, S
is ``max(0, max_k (c_k + ... + c_m))``, the largest sum of the last terms, so
the idle P is exact for a given order of events. That order is not seen at
the block's ports, and it changes P. Starting from a full pool, an RE that
ends 10 nodes under A followed by one that spends 10 nodes past A leaves
P = POOL_MAX - 10, and the same two REs in the other order leave
P = POOL_MAX. The top-level tests therefore bound P at rest between POOL_MAX
less every node spent past A and POOL_MAX less the sum of ``n - A`` over all
REs, and the checker twin of ``a_pool_idle`` holds it to the exact value.

The two are proved in a run of their own (task ``total``), which assumes
every property of the main proof and proves them by induction of length 1.
Within the main proof at length 10 the solver had not finished after 9
minutes with Yices, nor after 4 minutes with Boolector or 13 with
Bitwuzla, because the sum must be carried through the clamps bit by bit.
The split is sound because the main proof does not use the two properties,
so every state that is reachable from reset meets the assumptions of the
second run.

Every ``a_`` property and assumption is also a concurrent assertion of the
same name in a bound checker, so simulation runs it too. ``a_topup_cap``
stands in the engine checker, which knows the asking context, and holds every
top-up served to it within its cap. The tracked RE's own assumptions have no
twin, because that RE is a device of the harness, picked freely to stand for
every RE. What they state of an engine, a need of at most ``C - g`` for the
context that asks, is checked in simulation by the engine checker's
``topup_request_rule``. Properties named ``h_`` are induction invariants.

========= ===== =========== ===== ======================== ================
unit      task  method      depth size                     result
========= ===== =========== ===== ======================== ================
rob       prove k-induction 4     full                     pass
rob       cover bmc         12    full                     4 of 4 reached
dispatch  prove k-induction 10    POOL_MAX 512 to 4,095    pass
dispatch  total k-induction 1     POOL_MAX 512 to 4,095    pass
dispatch  cover bmc         30    POOL_MAX 512 to 4,095    17 of 17 reached
bound     prove k-induction 4     full, hard REs           pass
bound     soft  k-induction 4     full, hard and soft REs  pass
bound     cover bmc         6     full                     4 of 4 reached
arb       prove k-induction 4     4 requesters, 4-bit ages pass
arb       cover bmc         8     4 requesters, 4-bit ages 5 of 5 reached
apr       prove k-induction 4     full                     pass
apr       cover bmc         10    full                     3 of 3 reached
lookahead prove k-induction 2     2 records, 4 entries     pass
lookahead cover bmc         56    2 records, 4 entries     8 of 8 reached
========= ===== =========== ===== ======================== ================

The a priori RAM's harness (``formal/hsd_rob_apr_formal.sv``) tracks one
slot, picked freely during reset, with the bytes last written to it, and
plays the dispatcher and the LLR unit as the architecture note describes
them: writes in consecutive cycles go to consecutive slots, and the LLR unit
asks again for the same slot in the cycle after a retry. It proves that a
read that meets a write on its bank is retried (``a_write_wins_bank``),
that the read asked again is served (``a_retry_served``), that any other
read is served in the next cycle (``a_read_served``), that a read answers
once and only when asked, and that a served read of the slot returns the
bytes last written to it (``a_read_data``, with the stored word as the
invariant ``h_word_kept``). Each has a concurrent twin in the a priori RAM's
checker. That an erased RE's entry is zeros is the dispatcher's rule,
which its checker asserts in simulation (``a_apr_write_bytes``: the entry is
zero for an erased RE and the RE's bytes otherwise). Five planted faults on copies of the RTL,
each a deliberate test bug, are caught by the bounded task: a read that
ignores the bank clash, a retry that never rises, the other bank's data, a
write at the read's address and an answer to every request.

The bound unit's hard tasks hold its soft inputs off, which keeps them
fast for the planted faults. The soft task leaves the soft flag, the costs
and the preferred bits free and proves the same properties with Bitwuzla in
about six minutes, where Yices had not finished after 25 minutes and ABC's
PDR after 25 either. A planted fault that gives a soft RE in its tail the
extrinsic radius in place of D is caught by the soft bounded task and not
by the hard one.

Every formal property is listed below with its proof and its concurrent twin
in the bound checker. A k-induction proof holds at every depth, and the depth
given is the induction length. A cover is reached by bounded model checking
within the depth given, at the step shown. ``make formal`` ran the nine
tasks on the RTL before soft input, once the arbiter's proof was added, all
passing, together with the planted
faults below, all caught, in 18 minutes with two solvers at once (the make
variable ``FORMAL_SOLVERS``, one per core unless set) on a machine shared
with other jobs. The run of ``total`` took 1,016 s of that, the dispatcher's
``prove`` 282 s and each task of the arbiter about 1 s. With the look-ahead's
two tasks and seven faults added, ``make formal`` ran all eleven tasks,
passing, and caught all twenty-eight faults in 8 minutes 41 s with two
solvers, on the RTL with the look-ahead unit. Of that, ``total`` took 365 s,
the dispatcher's ``prove`` 66 s, the look-ahead's ``prove`` 42 s and its
``cover`` 14 s. An assumption is a
property of the unit's environment, and its twin checks that environment in
simulation. The twins of
the reorder buffer run in ``make unit-rob``, those of the pool in
``make unit-dispatch``, those of the bound unit in ``make unit-engine``,
those of the arbiter in ``make unit-llr``, and all of them in every
top-level test and in ``make coverage``.

=========================== ================= ============================ ==========================================
property                    proof             checker twin                 notes
=========================== ================= ============================ ==========================================
rob: writes to free slots   assumption        ``a_write_empty_slot``
rob: no write to a slot     assumption        ``a_write_free_apart``
being freed
``a_owner``                 k-induction 4     ``a_owner``                  the checker tracks every slot
``a_no_overwrite``          k-induction 4     ``a_no_overwrite``           per bank in the checker
``a_answer_asked``          k-induction 4     ``a_answer_asked``
``a_one_answer``            k-induction 4     ``a_one_answer``
``a_answer_slot``           k-induction 4     ``a_answer_slot``
``a_read_valid``            k-induction 4     ``a_read_valid``
``a_read_data``             k-induction 4     ``a_read_data``
``a_read_served``           k-induction 4     ``a_read_served``
``a_read_valid_slot``       k-induction 4     ``a_read_valid_slot``
``a_write_wins_bank``       k-induction 4     ``a_write_wins_bank``
``h_word_kept``             k-induction 4     none                         invariant on the RAM words
``c_read_served``           bmc 12, step 3    none
``c_write_wins``            bmc 12, step 3    ``c_read_retried``           the twin covers any retry
``c_read_and_free``         bmc 12, step 2    none
``c_slot_reused``           bmc 12, step 3    none
dispatch: descriptor fields assumption        ``a_input_cfg``
dispatch: broadcast cap     assumption        ``a_cap_range``
dispatch: need of 1 to 32   assumption        ``a_topup_need``
dispatch: POOL_MAX of 512   assumption        ``a_max_range``              the register's refusal of other values is
to 4,095                                                                   ``regs.test_pool_max_write``
dispatch: POOL_MAX moves    assumption        ``a_max_idle``               the twin requires only that nothing is in
with its reload                                                            flight
dispatch: reload when idle  assumption        ``a_reload_idle``
dispatch: credit of an RE   assumption        ``a_credit_known``
still out
dispatch: asking engine     assumption        ``a_topup_live``
holds an RE
dispatch: tracked RE        assumption        none                         a device of the harness, whose need rule
                                                                           is ``topup_request_rule`` of the engine
                                                                           checker
dispatch: slot freed only   assumption        ``a_free_after_credit``      bounds the REs out by the reorder slots
after the credit
``a_pool_ceiling``          k-induction 10    ``a_pool_ceiling``
``a_lent_no_wrap``          k-induction 10    ``a_lent_no_wrap``
``a_free_no_wrap``          k-induction 10    ``a_free_no_wrap``
``a_lent_sum``              k-induction 10    ``a_lent_sum``
``a_grant_first``           k-induction 10    ``a_grant_first``
``a_grant_cap``             k-induction 10    ``a_grant_cap``
``a_grant_layers``          k-induction 10    ``a_grant_layers``
``a_topup_one_hot``         k-induction 10    ``a_topup_one_hot``
``a_topup_to_requester``    k-induction 10    ``a_topup_to_requester``
``a_topup_waits_on_empty``  k-induction 10    ``a_topup_waits_on_empty``
``a_topup_amount``          k-induction 10    ``a_topup_amount``
``a_topup_within_need``     k-induction 10    ``a_topup_within_need``
``a_topup_cap``             k-induction 10    ``a_topup_cap``              in ``hsd_engine_chk``, for the context
                                                                           that asks
``a_pool_step``             k-induction 10    ``a_pool_step``
``a_pool_total``            k-induction 1     ``a_pool_total``             task ``total``, assuming the properties
                                                                           above
``a_pool_idle``             k-induction 1     ``a_pool_idle``              task ``total``
``h_init`` to ``h_track``   k-induction 10    none                         eleven invariants on the dispatcher's
                                                                           stages and the harness
``c_topup``                 bmc 30, step 6    none
``c_topup_full``            bmc 30, step 6    none
``c_topup_short``           bmc 30, step 22   ``c_topup_short``
``c_topup_wait``            bmc 30, step 22   ``c_topup_refused_empty``
``c_topup_turn``            bmc 30, step 6    none
``c_credit_and_topup``      bmc 30, step 22   none
``c_credit_dispatch_topup`` bmc 30, step 8    ``c_credit_dispatch_topup``
``c_credit_clamp``          bmc 30, step 7    none
``c_trimmed``               bmc 30, step 4    ``c_grant_trimmed``
``c_trimmed_clamp``         bmc 30, step 4    none
``c_credit_trimmed_topup``  bmc 30, step 8    none
``c_track_topup``           bmc 30, step 6    none
``c_track_to_cap``          bmc 30, step 6    none
``c_track_credit``          bmc 30, step 7    none
``c_reload``                bmc 30, step 1    none
``c_idle_short``            bmc 30, step 9    ``c_idle_short``
``c_short_clamp``           bmc 30, step 9    ``c_short_clamp``
bound: level masks of one   assumption        none                         the engine forms them
pending level
``a_tail_pass_below_ml``    k-induction 4     ``a_tail_pass_below_ml``     in ``hsd_engine_tail_chk``
``a_tail_base_at_ml``       k-induction 4     ``a_tail_base_at_ml``        in ``hsd_engine_tail_chk``
``a_tail_clip_at_ml``       k-induction 4     ``a_tail_clip_at_ml``        in ``hsd_engine_tail_chk``
``a_plain_unchanged``       k-induction 4     ``a_plain_unchanged``        in ``hsd_engine_bound_chk``
``c_tail_pass``             bmc 6, step 3     none
``c_tail_turned_away``      bmc 6, step 3     none
``c_plain_pass_at_ml``      bmc 6, step 3     none
``c_tail_leaf_at_ml``       bmc 6, step 3     none
arb: no offer in reset      assumption        ``a_no_offer_in_reset``
arb: offer held until       assumption        ``a_offer_held``
granted
arb: held offer only ages   assumption        ``a_offer_ages``
arb: valid ages span less   assumption        ``a_offer_span``
than half the range
``a_grant_one_hot``         k-induction 4     ``a_grant_one_hot``
``a_grant_valid``           k-induction 4     ``a_grant_valid``
``a_grant_spacing``         k-induction 4     ``a_grant_spacing``
``a_grant_oldest``          k-induction 4     ``a_grant_oldest``
``a_grant_after_idle``      k-induction 4     ``a_grant_after_idle``
``a_oldest_served``         k-induction 4     ``a_oldest_served``          for an offer that is the oldest in two
                                                                           cycles in a row
``c_tie_granted``           bmc 8, step 2     none                         REs in flight never share an age
``c_wrap_granted``          bmc 8, step 2     ``c_wrap_granted``
``c_oldest_overtaken``      bmc 8, step 3     ``c_oldest_overtaken``
``c_full_wait``             bmc 8, step 4     ``c_full_wait``
``c_all_offers``            bmc 8, step 2     none
lookahead: QR takes only    assumption        ``take_only_when_free``
while ``la_qr_free`` high
lookahead: each part of a   assumption        ``channel_written_once``     and ``order_written_once``
take written once, later
lookahead: offer held until assumption        ``re_held_until_ready``
taken
lookahead: n-th RE carries  assumption        none                         a device of the harness, the unit only
sequence number n                                                          carries the number
``a_quiet_after_reset``     k-induction 2     ``nothing_moves_in_reset``   the twin covers reset, not the cycle after
``a_no_path_in_reset``      k-induction 2     ``nothing_moves_in_reset``
``a_free_exact``            k-induction 2     partial                      ``records_full_means_wait`` holds one
                                                                           direction
``a_take_free_record``      k-induction 2     ``take_of_free_record``
``a_intake_after_channel``  k-induction 2     see notes                    ``pair_with_written_channel``
``a_chain_after_order``     k-induction 2     partial                      ``free_after_both_writes`` holds it for
                                                                           the last RE
``a_token_passes``          k-induction 2     missing
``a_re_passes``             k-induction 2     missing
``a_chain_in_order``        k-induction 2     missing
``a_chain_token``           k-induction 2     missing
``a_chain_pairs``           k-induction 2     none                         identities of the stand-ins, the unit
                                                                           testbench compares paths with the model
``a_path_in_order``         k-induction 2     ``path_in_order``
``a_path_of_re``            k-induction 2     missing
``a_token_path_zero``       k-induction 2     ``path_zero_above_layers``
``a_track_path``            k-induction 2     none                         tracked RE, a device of the harness
``a_path_held``             k-induction 2     ``path_held_until_ready``
``a_within_depth``          k-induction 2     ``unit_within_depth``
``h_count_order`` to        k-induction 2     none                         eight invariants on the unit's stages,
``h_re_groups``                                                            its records and the harness
``c_token_without_record``  bmc 56, step 2    none
``c_records_full``          bmc 56, step 4    ``qr_waits_cover``
``c_unit_full``             bmc 56, step 9    ``unit_full_cover``
``c_order_at_issue``        bmc 56, step 20   none
``c_erased_last_closes``    bmc 56, step 20   ``erased_last_cover``        the twin covers the intake
``c_record_reused``         bmc 56, step 21   none
``c_tracked_out``           bmc 56, step 51   none
``c_path_stored``           bmc 56, step 52   none
=========================== ================= ============================ ==========================================

The tail rule is proved on the bound unit alone. Every input is free in
every cycle, except that the level masks describe one pending level. The
harness follows each turn from stage 1 to stage 3 with its own switch
(``n >= A`` for a budgeted RE, above the leaf level) and its own D. In the
tail a node must pass exactly when its partial distance is below D
(``a_tail_pass_below_ml``), and the base and both radii handed to the
selection must be D less the partial distance above (``a_tail_base_at_ml``,
``a_tail_clip_at_ml``), so the selection keeps no candidate at or above D.
A second copy of the unit with the switch held off runs beside it, and every
output of a turn outside the tail, leaf turns of a tail included, must equal
that copy's (``a_plain_unchanged``). The properties hold without any
assumption on the counter distances. The first three have twins in
``hsd_engine_tail_chk``, which forms the switch from the context's own node
count and A, so simulation also checks the wiring of the switch.
``hsd_engine_bound_chk`` runs a second copy of the unit with the switch held
off beside the bound unit of every engine, and its ``a_plain_unchanged``
compares the two on every turn outside the tail. Coverage counts the lines of
that copy with the unit's own, and the copy sees only turns that the unit
itself runs. The same
checker holds the top-up rule (``a_topup_ask_rule``, ``a_topup_need_rule``)
in simulation only, because the bound unit's harness has no contexts.

The completion arbiter is proved at four requesters and 4-bit ages, so the
valid ages of the proof span fewer than 8. The harness finds the oldest valid
offer itself, all against all with the lowest requester number on equal
ages, and keeps the offers, grants and oldest offers of the two cycles
before. Its assumptions are what the requesters promise:

* no offer is valid in reset, because the requesters share the arbiter's
  reset;
* an offer stays valid until it is granted, and until then its age changes
  only to an older one;
* some valid offer has no valid offer older than it, which holds exactly
  when the valid ages span less than half the age range.

A grant must be one-hot, go to a valid offer and never follow a grant
(``a_grant_one_hot``, ``a_grant_valid``, ``a_grant_spacing``). It must go to
the oldest valid offer of the cycle before (``a_grant_oldest``), and a grant
must follow every cycle in which an offer was valid and none was granted
(``a_grant_after_idle``). ``a_oldest_served`` holds the bound of two cycles
for an offer that is the oldest valid offer in cycles t and t + 1, as the
test plan reads the third rule of the completion order. The checker
``hsd_llr_arb_chk`` carries every property and assumption as a concurrent
twin.

The look-ahead unit's order is proved on the unit at two records and four
entries (its parameters ``RECORDS`` and ``ENTRIES``), by k-induction of
length 2 with Bitwuzla. The intake and the chain are replaced by stand-ins
with the same ports and latencies (``hsd_lookahead_pre_standin.sv`` and
``hsd_lookahead_chain_standin.sv`` in ``formal/``), which carry identities
instead of arithmetic. Both stand-ins also reset their data, which the real
pipelines do not.

QR writes its take's number modulo 32 into the exponent, the first channel
word, the first diagonal entry, the entry of G above it and the order. The
intake's stand-in copies what it reads of the record into the bundle. The
chain's stand-in puts into a searched RE's path the sequence number, the
identities read at the intake and those of G and the order read at the
chain. A token's path is zero. The harness plays QR, ingest and rotation:

* QR takes a record only while ``la_qr_free`` is high, the n-th take takes
  record n mod ``RECORDS``, and each take's channel part and order are
  written once, in any later cycle and in any order across records.
* Ingest offers REs in order and holds an offer until it is taken. The n-th
  RE taken carries sequence number n modulo 16, which tells apart every RE
  that the unit can hold. Any RE can be erased or last in its group, so a run
  of erased REs without a last RE stands for a group that never reached QR.
* Rotation's ready is free in every cycle.

The harness counts groups by their last RE, so the group of an RE that
needs a record is the number of last REs ahead of it, and that group's take
has the same number. A record is in use from its take until its group's last
RE enters the chain. The properties require that:

* ``la_qr_free`` is low in reset and in the cycle after it, and from then on
  high exactly when fewer than ``RECORDS`` records are in use, and a take
  never finds its record in use (``a_free_exact``, ``a_take_free_record``);
* an RE that needs a record is taken only once its own take's channel part
  is written, and reaches the chain only with its own take's order written
  before or in that cycle (``a_intake_after_channel``,
  ``a_chain_after_order``);
* an erased RE that is not last is taken whenever the unit has room, whatever
  the records hold, and so is an RE whose channel part is in
  (``a_token_passes``, ``a_re_passes``);
* REs reach the chain in order, each with its own token flag and, when
  searched, every identity of its own take (``a_chain_in_order``,
  ``a_chain_token``, ``a_chain_pairs``);
* paths leave in order, one for each RE taken, held while rotation waits and
  zero for a token, and the unit never holds more than ``ENTRIES`` REs
  (``a_path_in_order``, ``a_path_of_re``, ``a_path_held``,
  ``a_token_path_zero``, ``a_within_depth``);
* the path of a searched RE, picked freely when it is taken, carries its own
  take's identity from every read of its record (``a_track_path``).

The induction rests on eight invariants. The harness counts the REs at each
boundary of the unit (taken, out of the intake, into the chain, out of the
chain, taken by rotation), and each invariant matches every stage of the
intake's delay line and its stand-in, every entry of the control queue, the
bundle buffer and the path FIFO, every stage of the chain's stand-in, the
output register and the reads in flight with the RE that it holds, and the
flags and contents of every record with the groups in use. The proof takes
under a minute. Yices in smtbmc had not finished the same induction step
after ten minutes, and ABC's pdr without the invariants had proved 3 of the
17 assertions after four. The cover task reaches every cover within 56 steps
from reset. Both records are taken, freed and taken again, the unit fills its
four entries, an erased last RE closes its group, an order comes in the cycle
of its RE's issue and the first path leaves at step 51.

Five of the properties have no twin in ``hsd_lookahead_chk`` yet, and three
have a twin that covers only part of them (table above), so simulation does
not check them in full. The identities of
``a_chain_pairs`` and ``a_track_path`` exist only in the stand-ins. In
simulation the unit testbench compares every path with the model instead.

``make formal`` also plants twenty-eight faults in copies of the RTL, and each
must fail: a read clash compared with ``!=``, a free that clears every slot,
a top-up that leaves P unchanged, a top-up sized before the completion and
the dispatch, a top-up from an empty pool, two engines served at once, a
dispatch that grants the cap, a completion that keeps B, a credit clamp that
ignores B, a trimmed dispatch that gives nothing to P, a top-up of 32
whatever the need, a tail base that keeps the counter distances, a tail
radius that keeps the clip radius, a switch one node late, a pending test
that ignores the radius, a switch of the leaf level, and in the arbiter a
grant in two cycles in a row, a grant to the youngest offer, equal ages won
by the higher requester, ages compared without the wrap and no further
grant while offers wait, and in the look-ahead unit a free flag one record
late, tokens that move the intake to the next record, a channel that stays
open after its group's last RE, an erased last RE that goes to the chain
without its order, an order written in the cycle of issue that is not taken
from QR, a limit of the unit one RE high and a path that passes the output
register while it holds. Each fault runs as a
bounded check from reset (task ``catch``) to the depth of its proof, so it
counts as caught only with a trace from reset, never by a failed induction
step alone, which may start from an unreachable state. Two faults, the
top-up sized before the completion and the dispatch and the top-up from an
empty pool, show only when the pool is empty or nearly so, which a pool of
512 nodes reaches after 16 top-ups. A bounded check of every step did not
pass step 10 in four minutes, so their task ``catch_empty`` checks the
assertions at step 23 alone, and finds each fault there in about 90 s. The
other faults fail within ten steps. The arbiter's task ``catch`` runs to
depth 6, past its proof's 4, because the fault that stops further grants
shows only at step 4. The look-ahead's task ``catch`` runs ABC's bmc3 to
depth 24, and its faults fail at steps 3 to 20. The path that passes the
output register shows only once two paths have left the chain, after step
51, so its task ``catch_fifo`` runs with a chain stand-in of 3 cycles, which
the unit cannot tell from the real one because it counts none of the
chain's cycles. It fails at step 24. The faults of the free flag, the limit,
the late order and the stale order fail on ``a_free_exact``,
``a_within_depth``, ``a_chain_after_order`` and ``a_chain_pairs``, and the
other three on the invariants first. The trim limit beyond L and C, the cap
table and the order in which engines are served are left to simulation.

Four deliberate test bugs were planted in copies to show new twins, never in
the product. With a shortfall that ignores the clamp at the ceiling, in a
copy of the dispatcher checker, ``make unit-dispatch`` failed
``a_pool_total`` and ``a_pool_idle`` in five of its seven tests. With the
tail switch also on at the leaf level, in a copy of the bound unit,
``make unit-engine`` failed ``a_plain_unchanged`` in eight of its tests.
With ages compared without the wrap, in a copy of the arbiter,
``make unit-llr`` failed ``a_grant_oldest`` and ``a_oldest_served`` in
``oldest_first_order`` and ``oldest_first_random``. With a grant in two
cycles in a row it failed ``a_grant_spacing`` in all seven tests.

Soft input
----------

The model's soft mode is the same search as its hard mode with the costs
and preferred bits of the detection algorithm note, and from the slice
descent with every a priori LLR at zero it gives the hard search turn for
turn (``test_soft_model.py``). Its unlimited soft search was checked against
exhaustive enumeration of the integer metric with costs, and its a
posteriori LLRs against floating-point max-log with a priori.
``hsd_lookahead.py`` is the bit-true look-ahead of the block (detection
algorithm note, Look-ahead), and ``soft_model.detect_lookahead`` runs a soft
RE from its path, as the scoreboard does. ``test_lookahead.py`` checks the
integer path against the floating-point estimator on the study's eight
draws (16,125 of 16,128 REs agree, the rest near ties) and the widths on
extreme inputs. ``soft_model.full_metric_path`` keeps the withdrawn
full-metric descent (study note, Full-metric descent).

* Unit tests: the engine testbench runs soft REs against the model's search
  (zero costs, whole trees, grants, tails, every radius code with bits that
  agree and disagree with the ML bit, starts away from the slices, costs up
  to their saturation, cuts and top-ups). The LLR unit, the a priori RAM,
  ingest, allocation control and rotation have soft cases of their own in
  their testbenches.
* Top level: ``test_soft.py`` covers interleaved soft and hard allocations
  in both output modes, every a priori stream error, the window both ways,
  a decoder stall, skips on either stream, an erased soft RE, a reset in
  the middle of the a priori stream and the sign rules, and
  ``test_soft_review.py`` has one test for each finding of the review of
  soft input (design review). ``test_soft_gap.py`` adds what the acceptance
  list of soft input needs beyond them: a check that every radius code,
  order and output mode changes a result, the window and the 32-RE limit
  with hard REs in them, a close with a skip or without a match, the
  interrupt enable and clear of each a priori error bit, a flagged beat and
  errors of both streams meeting in one cycle, a byte of -128 that
  changes a result, an erased
  RE inside an ASHORT, the first cycle after reset on the a priori port and
  the sign of L_D in extrinsic mode. The environment replays the a priori stream
  rules on its own and checks every RE against ``detect(..., la=...)``,
  the 128-bit status beat and the latency from the later beats.
* Targets: ``test_reduced_soft_*`` in ``test_targets.py`` measure the soft
  throughput, latency, exactness and budgeted accuracy at reduced size in
  ``make test``, and ``test_soft_*`` the same at full size in ``make measure
  HSD_FULL=1``, whose figures on the final RTL are in the README.
* Look-ahead: the unit testbenches of the look-ahead unit and of its
  datapath (``dv/unit/lookahead``, ``dv/unit/lookahead_core``) run against
  ``hsd_lookahead.py``, and the top-level modules ``test_latency_soft.py``
  (the 27 soft smallest-cap cases) and ``test_soft_lookahead.py`` (late a
  priori in every order mode, hard REs unchanged by soft a priori, a soft
  group cut short, a full record store and the line rate at group 4) run
  the block with it.

The a priori RAM has a formal task of its own (``apr``), the bound unit's
proof has a soft task beside its hard one, and the look-ahead unit's order
has a task of its own (Formal proofs). The pool's harness drives
``ingest_cap_seq``, the sequence number that matches a cap broadcast to its
REs, as a free input, which the solver had already treated as free while the
port was left undriven. It also wires the dispatcher's a priori write port
out to nets of its own, which no property reads. Every task passed with
that harness in the CI run on the final RTL. The ingest window is checked
by assertions in simulation only.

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

The run recorded with release 1.0, on the RTL before soft input, measured
99.0% of lines and 98.6% of branches, with every cover point hit. The CI
run on the final RTL measured 99.2% of lines (4,828 of 4,868) and 98.8% of
branches (2,193 of 2,219), with all 55 cover points hit.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 87 one-line faults, drawn with ``shuf``
from a fixed seed, 45 in control logic and 42 in data. The first 30 were
drawn across the units together, and later draws take a given number of rows
in control and in data logic from each unit named. The engine's sub-units,
the a priori RAM and the look-ahead's framing, intake and chain count as
units. A draw with ``SINCE`` set takes only lines changed since that
revision. Each row names its unit's own testbench where the unit has one,
and is applied to a copy of the tree and run against that test. These are deliberate test bugs and never touch the product. A
survivor gets a new test, or is proved equivalent (``equivalent.txt``), or is
waived with its reason (``waived.txt``, at most two). When the mutated line
lies in a function of its arguments alone, the proof first compares the
function with its mutant over every input. Otherwise, or when that does not
build, it matches the signals of the RTL and the mutant by name and proves
every pair equal by induction with the Yosys equivalence passes, and falls
back to eqy when a pair is left unproved.

Of the 87 rows, ``equivalent.txt`` lists two (M53 and M71) and
``waived.txt`` two (M31 and M60), the most allowed. The other 83 are
expected to be killed by their tests, which ``make mutants`` checks on every
run.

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
* Changes to ingest's admission and to QR's order tree removed the lines of
  M19 and M41 in turn. M41 and M42 were drawn in their places, in data logic
  as the rows they replaced.
* M43 to M52 were drawn from the leaf processor, the reorder buffer, the R
  store and the engine's enumeration and level, and M53 to M62 from the
  dispatcher and the engine's bound, turn, done and top-up units once their
  RTL for the tail rule was final.
* The oldest-first arbiter of the LLR unit removed the line of M30.
* M64 to M81 were drawn on the lines that soft input added or changed. Egress
  gave no row, because none of its changed lines takes a fault of the
  operator list. Matching cap broadcasts to REs by sequence number removed
  the line of M54 from the dispatcher, and M82 was drawn in its place.
* M83 to M94 were drawn on the lines changed by the full-metric descent in
  rotation (M83 to M86), the trim at the load in the dispatcher (M87 to M90)
  and the admission at QR's rate in ingest (M91 to M94), two rows in control
  and two in data logic from each unit. The first two changes were
  withdrawn, their lines went, and M83 to M90 left with them.
* M95 and M96 were drawn on the lines of egress changed by the hold from the
  first byte, one in control and one in data logic.
* The split of rotation's advance into a front and a back advance removed
  the line of M66, and M97 was drawn in its place.
* M98 to M112 were drawn on the lines changed by the look-ahead work, four
  from the look-ahead's framing and two each from its intake and chain, QR,
  ingest and rotation. M104 does not elaborate, so it left, and M112 was
  drawn in its place. A later change of the chain's rows removed the line of
  M105, and M113 was drawn in its place and is killed by
  ``unit-lookahead_core``.

In the CI run on the final RTL every one of M91 to M96 was killed by its
unit testbench (``unit-ingest`` and ``unit-egress``), and the table gave 69
killed, M53 and M71 equivalent and M31 and M60 waived of 73 rows.

On the integrated block with the look-ahead, the table gave 83 killed, M53
and M71 equivalent and M31 and M60 waived of 87 rows, in 285 s of wall time
with three mutants at once (``run.py --jobs 3``, which is ``make mutants``
with its number of jobs). Of the new rows, M103 and M111 survived the first
run and are now killed (below), and M104 did not build.

M43 to M62, the eleven QR rows and the remapped rows M09, M10, M14, M17 and
M42 were first run with ``run.py --jobs 2``. All were killed but M10, M31,
M44, M52, M53, M60 and M62. M10 is now killed by ``small_re_one_sided_stall``
in the egress testbench, whose long stalls on one output at a time fill the
leave FIFO. M62 is now killed by ``topups_near_finish_by`` in the engine
testbench, whose top-ups are asked for while the turns left before the
finish-by time bound the need. M52 is now killed by ``full_scale_channel`` in
the engine testbench, and M53 is proved equivalent. M44 showed that the
leaf's forcing of counter distances past Qm did nothing, so the forcing was
taken out of the RTL, the row left with its line, and M63 was drawn in its
place. M60 is waived with M31.

The full run of ``make mutants`` in the CI run at commit 7a3e7f0, before
soft input, had 49 rows. It killed 46, proved M53 equivalent and left M31 and
M60, which are waived, in 137 s of wall time on eight cores. Of the rows drawn
for soft input, M71 and M77 survived their tests at first. The rows that
have survived a run are these.

===== ========== ===============================================================
row   unit       outcome
===== ========== ===============================================================
M10   egress     survived ``unit-egress``, now killed by
                 ``small_re_one_sided_stall`` in ``test_egress.py``
M11   engine     killed by ``reset_in_mid_search`` in ``test_engine.py``
M31   qr         waived
M44   leaf       survived ``unit-engine``, its unread forcing taken out of the
                 RTL, so the row left with its line
M52   level      survived ``unit-engine``, now killed by
                 ``full_scale_channel`` in ``test_engine.py``
M53   dispatch   survived ``unit-dispatch``, proved equivalent
M60   done       waived: survived ``unit-engine``, unseen at the engine's ports
                 and not proved, because the done unit differs with its
                 inputs free
M62   top-up     survived ``unit-engine``, now killed by
                 ``topups_near_finish_by`` in ``test_engine.py``
M71   enum       survived ``unit-engine``, proved equivalent by comparing the
                 masked-minimum function with its mutant
M77   rob_apr    survived ``unit-rob_apr``, because a read with both banks
                 enabled returns the same data, then the a priori RAM's
                 checker gained ``a_bank_enable_asked``
M103  intake     survived ``unit-lookahead_core``, now killed by the pipeline
                 checker bound to the matched filter
M111  rotate     survived ``unit-rotate``, now killed by
                 ``path_levels_above_layers`` in ``test_rotate.py``
===== ========== ===============================================================

M11 inverts the reset branch of the engine's stage-2 flops, so no context
advances after reset. The engine testbench then waited for a free context
without a bound, so the mutant hung until the 900 s wall-clock limit, which
is no kill. The wait is now bounded by the longest RE a context can hold.
``reset_in_mid_search`` runs first in the module. It resets the engine with
four REs in mid-search and offers a new load in the first cycle after
reset. The four new REs must then match the model within 2,000 cycles, and
none of the dropped REs may complete.

M52 cuts the odd multiples of r to 21 bits, which only matters once 15 r
passes 2^21, at r above 139,810. The largest r of the directed cases before
was 95,372.
``full_scale_channel`` runs two 256-QAM REs on orthogonal channel columns of
full-scale entries with Hadamard signs, where every r is 185,358, and the
mutant ends both with node counts that differ from the model.

M53 changes the dispatcher's credit return only when the grant equals the
node count, where the return is zero either way. The induction proves the
unit equivalent in about 20 s. eqy alone split it into some 7,500 partitions.

M71 takes the later of two equal costs in a masked minimum, which returns the
same value. The induction over the enumeration unit had not finished after
20 minutes, and the comparison of the function with its mutant proves it in
about 8 s.

M44 and M60 change values that no port of the engine shows. M44 leaves the
leaf's counter distance of bit Qm below DMAX, and stage 3 reads only the bits
below the Qm of the same RE, because a load only goes to a context with no
turn in flight. M60 copies bit 4 of each 16-QAM level to ``k Qm + 4``, which
the next level's bit 0 overwrites, except at record position 16, where the
leaf's distance and ML bit of level 3 bit 4 are still DMAX and 0, because the
leaf never updates a bit at or above Qm and a load resets the context.
Both are equivalent only under an invariant of the whole engine, which the
induction over matched signals does not find, and each unit differs from its
mutant with its inputs free. M44 was resolved by taking the unread forcing
out of the leaf processor, and M60 is waived.

M111 lets rotation read level L of a look-ahead path entry. Rotation must
ignore the levels at and above L, which the look-ahead leaves unspecified,
but the rotation testbench gave zeros there. ``path_levels_above_layers``
runs soft REs at L = 2 and 3 in every modulation with random symbols at
those levels and expects the model's output unchanged.

M103 resets the matched filter's second-phase flag high, so the filter puts
out one stray value two cycles after reset. The intake's delay buffer takes
it and reads it back with no RE to use it, and the intake's ports do not
show it, but the filter's own output does. ``hsd_lookahead_pipe_chk`` is now
also bound to the matched filter, with the intake's stage of its output, and
its assertion that nothing leaves a pipeline before its latency has passed
since reset kills the mutant.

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
for. The full block took more than 16 GB in the simulator and was stopped,
so the netlist is a build with two engines (``ENGINES=2`` on ``hsd_top``),
which ``make gate-netlist`` synthesizes before ``make gate`` runs.
``test_smoke`` holds a soft test (``test_soft``) beside its two hard ones,
which sends a priori bytes at every rank in both output modes. On the final
RTL the netlist has 2,186,559 cells, and every simulation of it takes about
14.5 GB. ``test_reset_x`` and the three smoke tests passed at gate level,
each run with the machine otherwise nearly idle. Two earlier runs beside an
equivalence proof were stopped by the machine for memory, ``test_reset_x``
at its start and ``test_soft`` after the two hard smoke tests had passed.

``test_reset_x`` holds ``rst_n`` low for four cycles with every input
held low, the a priori stream's among them, checks that both ready outputs,
``pready`` and both ``tvalid`` are low in reset and until the block has left
it, and that every control output (ready, valid, ``tlast``, ``irq``,
``pready`` and ``pslverr``) is known for 64 cycles after that. It runs on
the RTL too, also from unknown values, with ``make rtl-reset_x``.

Known failures
--------------

``dv/known_failures.txt`` lists seven tests, each also in the README's
known issues. ``make test``, ``make measure``, ``make coverage`` and the
other targets that run top-level modules read the list, so a listed failure
does not fail them, and the results check reports a listed test that passes.
``make unit-NAME`` does not read it. All seven run in ``make measure`` and
fail at full size on most seeds.

====================================== ================= ========================================
test                                   target            reason
====================================== ================= ========================================
``test_throughput_one_allocation``     ``measure``       One allocation with nothing behind it
                                                         takes 4.405 to 5.344 cycles per RE at
                                                         group 4 and 3.854 to 4.978 at group 12
                                                         over seeds 1 to 12, against 4.19.
``test_budgeted_ber``, ``_group6``,    ``measure``       The budgeted BER is above 1.15 times
``_group12``                                             unlimited on 39 of 60 draws (seeds 1
                                                         to 20 at each group size), 1.27 pooled.
``test_soft_ber``, ``_group6``,        ``measure``       The soft a posteriori BER is above 1.15
``_group12``                                             times unlimited on 35 of 60 draws,
                                                         1.35 pooled.
====================================== ================= ========================================

``test_budgeted_ber`` passes at seed 1 (1.14 times), the draw that the
target was first read on.
