Test plan
=========

The top-level tests drive ``hsd_top`` from cocotb through models of the
channel estimator, the APB master and the LDPC-side sink. Every LLR byte
and every status field that can be predicted is compared with the
bit-true reference model, which is written from the interface
specification and the detection algorithm note. The tests live in
``dv/top`` and run with ``make top-NAME`` for a module ``test_NAME.py``.

Environment
-----------

``dv/top/hsd_env.py`` holds the testbench. The clock runs at 384 MHz and
``rst_n`` is driven by the test, asserted between clock edges. The
simulator starts every flop from a random state. Every test body runs
under a watchdog counted in clock cycles, so a hang fails the test. A test
also fails when anything logged an error while it ran, and when it leaves
its environment running. An environment stops its sinks, monitors and
helper coroutines when it finishes, and its clock when the next one is
built, so a test that builds several drives the ports from one at a time.
``test_reset_x`` uses neither the random start nor the environment. It
starts from unknown values and drives the ports itself for a fixed number of
cycles.

The parts of the testbench are:

* APB master. It waits for ``pready`` but records wait states, and the
  register test requires none. It checks ``pslverr`` on every access.
* Source. One Rayleigh channel is drawn per group of 4, 6 or 12
  subcarriers, with the modulation's normalization folded into H. The
  signal is scaled so that each part of y has an RMS of 1/6 of full
  scale, and y = H a + n is quantized to 16 bits. SNR is the signal
  power of one layer over the noise power at one receive antenna. The
  noise variance field is rounded to ``nv_m`` and ``nv_e``. Beats are
  packed as the interface specification gives them, with the allocation
  number on the flagged first beat, and random ``tvalid`` gaps can be
  added.
* Sinks. Each output port has its own ``tready`` pattern (always ready,
  random, or held). A beat held without ``tready`` must not change or
  drop. LLR bytes are reassembled by ``tkeep``, which must be contiguous
  from byte 0. A partial beat must end on an RE boundary, and ``tlast``
  must come exactly at the allocation's last byte.
* Ingest view. An independent replay of the ingest rules on the beats
  that were actually sent says which REs are searched, with which data,
  and which are erased. It follows flagged beats, skipped descriptors,
  misordered beats, ``tlast`` before a symbol's last beat and a missing
  ``tlast``, and counts the MISORDER, SHORT and NOTLAST events. It is
  used where beats are lost, added, cut short or sent with the wrong
  allocation number.
* Decoder model. Soft allocations get one a priori LLR per coded bit
  from the model's generator at a chosen mutual information (0.5 unless
  a test says otherwise), as bytes with FA fraction bits. They are packed
  in LLR-stream order on ``s_axis_apr``, with the flag and the allocation
  number on the first beat, the beat index modulo 256 on the others and
  ``tlast`` on the last. The decoder model
  has its own ``tvalid`` gaps and pauses, independent of the source. The
  environment drives the port only when the design has it, so the hard
  tests run unchanged on a design without soft input, and a soft test
  fails at once on such a design.
* A priori view. An independent replay of the a priori stream rules on
  the beats that the block took says, for every RE of a soft allocation,
  whether its bytes came in, whether it runs with zero a priori after an
  early ``tlast`` (ZAPR) or whether it leaves erased, with the bytes taken
  and the cycle of the beat that settled it. It follows skips, closes by
  a flagged beat, flagged beats that match no pending soft descriptor,
  beats while nothing is open, wrong beat indices, an early and a missing
  ``tlast``, and counts the AMISORDER, ASHORT and ANOTLAST events.
* Scoreboard. Allocations must leave in push order with the predicted
  tag. Each RE is replayed in the model with the node limit taken from
  its status beat, as listed below, and its LLRs, node count, ending
  flags, ZDIAG and TAIL are compared. A budgeted RE is replayed with
  its AVG, so the nodes past AVG follow the tail rule. In
  minimum-residual order the model scores the group with the first
  received vector that ingest took for it.

================= ===========================================
status ending     node limit given to the model
================= ===========================================
DONE, budgeted    GRANT, and the model must end complete
DONE, unlimited   none, and the model must end complete
EXH or CUT        NODES, and the model must end on the grant
NLIM              none, and the model must reach 2^18 - 1
================= ===========================================

The scoreboard also checks these invariants on every RE:

* exactly one of DONE, EXH, CUT and NLIM is set, and CAPL is set exactly
  when EXH is set with GRANT equal to the cap;
* L <= GRANT <= CAP and NODES <= GRANT for budgeted REs, and GRANT is
  2^18 - 1 for unlimited REs;
* every nonzero LLR has the sign of the model's ML bit, no LLR is -128,
  and none exceeds the clip level;
* an erased RE has ERAS set and all-zero LLRs;
* TAIL is set exactly when a budgeted RE that was searched has NODES
  above AVG;
* when the sink has been ready throughout, a budgeted RE leaves within
  4 x cap + 200 cycles of its received-vector beat, also when an unlimited
  allocation is ahead of it. With soft allocations in the run the cycle
  counts from the later of the RE's own last beats on the two streams and
  the last a priori beat of every RE ahead of it. A test that holds the sinks and releases them
  again gives the cycle of the release, and only the REs whose received
  vector came at or after it are timed. Where beats are lost, repeated or
  swapped, an RE is timed from the beat that the ingest view says ingest
  took for it. The scoreboard counts the REs it timed, those left out for
  a stall and the budgeted REs it could not time, so a test can require
  that the check ran.

On a design with soft input the scoreboard also checks:

* a soft RE is replayed in the model with the a priori bytes that the
  view says the block took, or zeros for a ZAPR RE, with POST and FA
  from its descriptor;
* HARD equals the model's hard bits in output order, with nothing past
  ``L Qm`` and zero for an erased RE, ZAPR is set exactly on the REs the
  view marks, and bits 127:97 are zero;
* every nonzero a posteriori LLR, and every LLR of a hard RE, has the
  sign of its HARD bit as well as that of the model;
* no soft RE leaves before the a priori beat that completed its bytes;
* ZAPR_COUNT equals the ZAPR REs that were searched.

The scoreboard replays a soft RE with the slice descent above the soft
leaf, as the block without the look-ahead unit does. An environment built
with ``descent="lookahead"`` replays it with the look-ahead path of the
model as its first descent instead. The look-ahead tests below select it,
and ``HSD_DESCENT=slice`` runs them with the slice descent on a block
without the unit.

The pool register is read at quiet points and every 7 to 300 cycles in
the tests that stress it, and P + B must never exceed POOL_MAX. The
counter registers, TAIL_COUNT among them, are compared with the sums
over the status stream, with the model's node count for unlimited REs
without status, and ERR_COUNT with the events of the ingest view and the
refused pushes.

The tests of ``test_budget.py`` also hold every budgeted status beat to
the top-up rules. A one-layer RE never has GRANT above AVG, and a GRANT
above AVG needs NODES of at least GRANT - 40, because a context asks
only with 8 nodes or fewer left and a top-up brings at most 32. The
other modules leave this check off, so that they still pass on a design
without the tail rule where no RE passes AVG.

Sizes are reduced by default so that each module runs in a few minutes.
``HSD_FULL=1`` selects the full sizes, and the ``HSD_*_PRB`` variables in
the test modules set single sizes. The soak tests of ``test_soak.py`` draw
about 1,000 REs each by default, 10,000 with ``HSD_FULL=1``, and
``HSD_SOAK_RES`` sets the number. Their traffic follows the simulation
seed (``SEED=N``), so each seed is a different run. ``make test`` runs the
soak module on seeds 1, 2 and 3 whatever ``SEED`` is, each in a folder of
its own: the whole module on seed 1 and its random tests on the other two,
because the cases found by the soak keep their own seeds. ``make
soak-seeds`` runs these three alone, and ``make top-soak`` runs the whole
module on ``SEED``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - what it does and covers
     - requirement or review finding
   * - ``smoke.test_budgeted``
     - one PRB for each of 1 to 4 layers and QPSK to 256-QAM, budgeted,
       then the counters
     - whole path, counters
   * - ``smoke.test_unlimited``
     - the same 16 configurations in unlimited mode at 30 dB
     - node limit and GRANT of unlimited REs
   * - ``mixed.test_rank_interleave``
     - rank 1 and 2 allocations between rank 4 ones, group sizes 4, 6
       and 12, pushed back to back
     - rank 1 and 2 interleaved with rank 4
   * - ``mixed.test_modulation_change``
     - rank 4 allocations from QPSK to 256-QAM while engines are busy
     - modulation change under traffic
   * - ``mixed.test_distance_ties``
     - y = 0 and identical channel columns, budgeted and unlimited
     - distance ties
   * - ``mixed.test_zero_diagonal``, ``test_zero_diagonal_sorted``
     - two identical columns in natural and sorted order
     - zero R diagonal, ZDIAG, layer still searched
   * - ``mixed.test_budgeted_behind_unlimited``
     - two unlimited allocations, each followed by a budgeted one, pushed
       back to back. The first received vector of each budgeted allocation
       must be taken after the last LLR beat of the unlimited one.
     - budgeted REs held behind an unlimited allocation, latency
   * - ``flow.test_reorder_full``
     - 600 one-layer QPSK REs against a held sink until the input
       stalls with at least 512 REs taken, then release
     - sink stall that fills the reorder buffer
   * - ``flow.test_backpressure``
     - random ``tready`` on both outputs, random input gaps, one
       allocation without status
     - nothing lost, duplicated or reordered
   * - ``flow.test_partial_flush_between_symbols``
     - one PRB, one layer, QPSK, with a pause between the symbols
     - partial-beat hold of 16 cycles from the beat's first byte
   * - ``flow.test_partial_flush_inside_symbol``
     - the same pause after the first group
     - flush inside a symbol
   * - ``flow.test_small_re_one_sided_stall``
     - 20 one-layer QPSK allocations with status, back to back, with
       source pauses of 17 to 200 cycles. The LLR sink is held for 150
       to 450 cycles at a time while the status sink is ready, then the
       other way round. The counters are compared at the end.
     - small REs packed 8 to a beat under a long stall on one output,
       partial-beat flush, nothing lost, duplicated or reordered
   * - ``flow.test_small_re_random_stalls``
     - 12 such allocations with independent stalls of 1 to 300 cycles
       on both outputs and random input gaps
     - the same under independent stalls on both outputs
   * - ``reset.test_reset_mid_traffic``
     - reset during a 256-QAM allocation, reset values of every register,
       then a new allocation
     - reset in mid-traffic, ports quiet in reset
   * - ``reset.test_access_first_cycle``
     - an APB read and an input beat presented in the first cycle after
       ``rst_n`` rises. The read must see exactly two wait states and
       complete in the first cycle after the block has left reset.
     - access in the first cycle after reset
   * - ``reset.test_error_meets_reset``
     - reset lands on a refused push and on stray beats dropped every
       cycle, then ERR and ERR_COUNT are read twice. A refused push is then
       the first access after a second reset.
     - an error event meeting reset, access in the first cycle after reset
   * - ``reset.test_reset_outputs_held``
     - reset while the LLR output holds a refused beat and the status
       sink is stopped, then no beat for 300 cycles and a new allocation
       with tag 0
     - reset in mid-traffic with the outputs stalled
   * - ``reset.test_drop_until_flag``
     - the tail of an interrupted allocation before a flagged first beat
     - drop until a flagged first beat, MISORDER
   * - ``reset.test_alloc_number_mismatch``
     - a whole allocation with the wrong number, then the right one
     - allocation number check, ``irq``
   * - ``reset_x.test_reset_from_x``
     - every flop starts unknown and ``rst_n`` is low for four cycles. The
       ports that must be quiet in reset stay low until the block has left
       it, and every control output is known for 64 cycles after that. It
       runs with ``make rtl-reset_x``, which ``make test`` includes, and on
       the synthesized netlist with ``make gate``.
     - ports quiet in reset, control outputs known after a reset from
       unknown values
   * - ``regs.test_register_map``
     - reset values, read-write masks, undefined addresses, no wait
       states
     - register map
   * - ``regs.test_push_checks``
     - every field check, boundary values that pass (ORDER 2, RADIUS 2
       and 7 among them), a full queue
     - push checks, BADDESC, QFULL, STATUS counts
   * - ``regs.test_pool_max_write``
     - POOL_MAX in and out of range, with an entry held and with traffic
     - POOLWR, DR10
   * - ``regs.test_irq``
     - ``irq`` against ERR and ERR_EN
     - error interrupt
   * - ``regs.test_w1c_set_wins``
     - a stray beat sets MISORDER while a W1C of it lands from two cycles
       before to four after, with the set edge found from ``irq``
     - W1C set wins
   * - ``control.test_header_matches_map``
     - the register header against the register map typed in from the
       specification: offsets, fields, error bits, reset values, limits
       and recommended settings, and no name the map lacks
     - register header
   * - ``control.test_undefined_addresses``
     - all-ones and zero writes, then a read, at every word address
       outside the map (1,003 of them) and at unaligned addresses inside
       it, then every register compared with its value before
     - undefined addresses, address decode
   * - ``control.test_read_only_and_w1c``
     - writes to every read-only register, reads of PUSH, pushes with
       any write data, W1C with zeros, with ones on clear bits and on
       bits 31:7
     - access types
   * - ``control.test_push_limits``
     - 22 refused descriptors at field values that the register widths
       allow, sums that wrap in the field width and unlimited
       descriptors among them, and 16 accepted ones at the limits
     - push checks, ERR_COUNT
   * - ``control.test_back_to_back``
     - 32 accesses with ``psel`` held high between them, from the first
       cycle after reset, each checked by the next
     - back-to-back APB, access in the first cycle after reset
   * - ``control.test_access_in_reset``, ``test_reset_in_access_phase``
     - accesses whose phases start while ``rst_n`` is low, and ``rst_n``
       falling in the access phase of a write. Each must complete once,
       at the edge after the block leaves reset.
     - APB access meeting reset
   * - ``control.test_random_accesses``
     - 3,000 random accesses in back-to-back bursts with resets between
       them, against a register model written from the specification
     - register map, push checks, POOLWR, ``irq``, queue to full
   * - ``control.test_irq_walk``
     - six ERR bits set by their own events, then 80 random ERR_EN
       writes, W1C clears and refused accesses, with ``irq`` compared in
       the cycle of every ERR read
     - error interrupt, sticky bits
   * - ``control.test_queue_life``
     - STATUS BUSY, held and pending before and after an allocation's
       first beat and last RE, a full queue and one more, 22 allocations
       with refused pushes between them and tags past 15
     - descriptor queue, tags
   * - ``control.test_push_meets_completion_below_full``
     - a good push placed from 3 cycles before to 8 after the completion
       of the oldest of five allocations
     - push meeting a completion
   * - ``control.test_push_meets_flagged_beat``
     - the flagged first beat of an allocation placed from 2 cycles
       before to 3 after the push of its descriptor
     - push meeting a flagged beat
   * - ``control.test_pool_at_minimum``
     - POOL_MAX at 512 while one RE in eight borrows, then a cap-32
       allocation
     - pool at the register's lower limit
   * - ``control.test_flag_not_first_column``
     - flagged beats of kind 1, of symbol 1 and of a received vector
       before an allocation and inside one
     - flagged beat that cannot start
   * - ``control.test_skip_whole_queue``
     - with 16 entries held, the newest allocation's first beat skips
       the other 15 (1,440 erased REs), then a flagged beat with its own
       number closes it with nothing pending
     - skip of a full queue, close that matches nothing
   * - ``control.test_flag_with_nothing_pending``
     - the first beat of an allocation not yet pushed closes the open
       allocation with nothing pending, and its descriptor is pushed 300
       cycles later with fresh beats behind the stale ones
     - close that matches nothing, stale beats never paired with a later
       descriptor
   * - ``control.test_enable_toggled_under_traffic``,
       ``test_disable_mid_allocation``
     - CTRL.ENABLE cleared and set every few cycles under traffic with
       gaps and stalls, and cleared for 600 cycles in mid-allocation
     - CTRL.ENABLE in mid-allocation
   * - ``review.test_dr1_pool_ceiling``
     - 30 dB then 10 dB at 4 layers, 256-QAM, cap 512, pool read every
       64 cycles. Some pool read while the 10 dB allocation runs must show
       lent nodes, and some of its REs must get a grant above AVG.
     - DR1
   * - ``review.test_dr2_slot_wait``
     - a scrambled first RE, then 575 easy REs at 30 dB and group size 4.
       The first RE must reach grant 512, more than 512 REs must be taken
       before it leaves, and RE 512 must be taken before it, so that RE 512
       waits for slot 0. At 20 dB the easy REs draw top-ups too, and the
       first RE ends near grant 130 before the buffer fills.
     - DR2
   * - ``review.test_dr3_cap_broadcast``
     - a cap-8 allocation behind a cap-512 one with hard REs. Some
       cap-512 RE must be cut and leave before its own finish-by time.
     - DR3
   * - ``review.test_dr5_first_leaf_anchor``
     - REs that end after one leaf (grant L at 2 and 4 layers, one layer
       budgeted and unlimited), each sent at radius 1 and under every
       adaptive code. Every LLR must equal the radius-1 output and the
       model's fixed-clip LLRs, with NODES equal to L.
     - DR5
   * - ``review.test_dr6_erased_groups_free_entries``
     - 20 groups erased after their columns arrived (``tlast`` on the last
       column in 10 symbols, a misordered beat after the columns in 6,
       and 4 allocations closed by the next flagged beat), then 34 groups
       of normal traffic. Every RE must leave, and the R store entries
       that QR writes and the dispatcher frees, counted by hierarchy, must
       both equal the 54 groups.
     - DR6
   * - ``review.test_dr4_clip_radius_exponent``
     - the same statistics on a channel 16 times smaller (group
       exponent 9 or more), fixed radius
     - DR4
   * - ``review.test_dr8_near_tie``
     - a noise variance field far above the real noise, so that most
       LLRs round to zero
     - DR8
   * - ``review.test_dr9_budget_above_supply``
     - A = C = 128 at 10 dB. Some RE must be trimmed or cut.
     - DR9
   * - ``review.test_dr10_settings_per_descriptor``
     - F and STAT_EN changing between allocations in flight, POOL_MAX
       refused while busy. Each allocation's flagged beat must come before
       the last LLR beat of the one ahead.
     - DR10
   * - ``review.test_dr13_fast_admission``
     - a scrambled first RE, then easy REs at 30 dB, group size 12, with
       the checks of DR2. The first 512 REs must also arrive less than
       4.19 cycles apart on average.
     - DR13
   * - ``review.test_pool_borrowing_hard_res``
     - 5% of REs at 6 dB among REs at 22 dB, BER against unlimited
       search reported. Some hard RE must get a grant above AVG.
     - pool borrowing
   * - ``review.test_lost_and_surplus_beat``
     - one received vector left out, one sent twice, then a clean
       allocation
     - lost or surplus beat, erasure
   * - ``review.test_long_stall_then_search``
     - 528 REs and a 6,000-cycle sink stall. REs past the 512 reorder
       slots must wait for a slot from more than ``4 C + 120`` cycles
       before the release, and no RE may be cut or, among those, trimmed.
     - time stops during a stall
   * - ``review.test_zero_diag_nonzero_llrs``
     - as ``test_zero_diagonal``
     - zero-diagonal layer keeps its LLRs
   * - ``review.test_lower_cap_after_cap512``
     - a cap-32 allocation at group size 12 behind a cap-512 one. Some
       cap-512 RE must be cut and leave before its own finish-by time.
     - latency across caps
   * - ``review.test_partial_beat_inside_allocation``
     - a pause after 40 bytes of one allocation
     - partial beat inside an allocation, ``tlast`` only at the end
   * - ``modes.test_radius_codes``
     - 16 allocations pushed back to back, one budgeted and one unlimited
       for each radius code 0 to 7, over 1 to 4 layers, QPSK to 256-QAM,
       group sizes 4, 6 and 12, natural and sorted order. Each adaptive
       code must change the model's result against fixed clipping on
       some RE.
     - adaptive radius, every code bit-true
   * - ``modes.test_radius_change_busy``
     - nine 4-layer allocations whose radius code changes each time, at
       12 to 20 dB with budget 64. Each must start before the previous
       one has left.
     - radius change while engines are busy
   * - ``modes.test_order_change_busy``
     - eight 4-layer allocations at group size 4 with light searches,
       order 0, 2, 1, 2, 0, 1, 2, 0. Received vectors of every last group
       must wait for ``tready``, which shows a QR backlog at each change.
     - ordering change while QR is busy, minimum-residual order
   * - ``counters.test_counters_after_errors``
     - 16 mixed allocations pushed before any beat, with two bad pushes, a
       push on the full queue and a bad push on the full queue, then
       ``tlast`` on a received vector, on a last column and in a last
       symbol, ``tlast`` missing inside and at the end of an allocation,
       a misordered beat followed by three dropped beats, and a skipped
       descriptor. Every counter and ERR are compared, and B must be 0
       at the end.
     - counters, ERR_COUNT, SHORT, NOTLAST, MISORDER, skip
   * - ``counters.test_dropped_tlast``
     - a stray beat with ``tlast`` before any flagged beat, a misordered
       beat with ``tlast`` in place of a symbol's last beat, and a symbol
       whose ``tlast`` beat is dropped after a misordered beat. ERR_COUNT is
       read after each and ERR must hold MISORDER alone.
     - a dropped beat's ``tlast``
   * - ``counters.test_close_after_dropping``
     - dropping runs through the ``tlast`` of an allocation's last symbol,
       and the next flagged beat closes it with no further event
     - close of an allocation that is dropping beats
   * - ``counters.test_drop_to_end_of_last_symbol``
     - column 1 of a one-symbol allocation is lost, its twelve received
       vectors are dropped through the symbol's ``tlast``, and twelve
       surplus column beats follow with nothing pending. Every surplus
       beat is taken in the cycle after the one before and is one
       MISORDER event, ``tready`` stays high, a push alone changes
       nothing, and the next flagged beat closes the allocation with no
       further event and starts the next one.
     - drop that erases the allocation's last RE
   * - ``counters.test_drop_to_end_from_later_symbol``
     - as above with the drop starting in the second of two symbols, and
       column 0 of either symbol and of a symbol past NSYM among the
       surplus beats
     - no resynchronization after the last symbol
   * - ``counters.test_drop_to_end_with_next_pending``
     - as the first with the next descriptor pending and the whole stream
       sent at once. No unflagged beat starts the pending allocation.
     - drop past the end with a descriptor pending
   * - ``counters.test_close_by_later_descriptor``
     - a flagged beat closes an open allocation and skips one descriptor
     - close and skip in one cycle
   * - ``counters.test_skip_several``
     - three descriptors skipped by one flagged beat, an open allocation
       closed with three skipped, and one closed by a flagged beat that
       matches nothing, ERR_COUNT read after each
     - several skips in one cycle, close and drop in one cycle
   * - ``counters.test_errors_meet_in_one_cycle``
     - a bad push on a full queue among 300 stray beats dropped one a
       cycle
     - events of several kinds in one cycle
   * - ``counters.test_push_meets_completion``
     - a full queue whose oldest allocation's ``tlast`` beat is held and
       released, with a push or a STATUS read placed from 3 cycles before
       to 8 after the transfer. A push must be refused exactly where
       STATUS still reads 16.
     - push on a full queue meeting a completion
   * - ``counters.test_pool_max_meets_completion``
     - the same with one allocation, a POOL_MAX write and a read of
       STATUS.BUSY. A write must be refused exactly where BUSY still
       reads 1.
     - POOL_MAX write meeting the block's return to idle
   * - ``counters.test_enable_meets_beat``
     - stray beats every cycle while CTRL.ENABLE is cleared and set again.
       The last beat must be taken in the cycle of the clearing write and
       the next one in the cycle after the setting write, each counted.
     - CTRL write meeting an input beat
   * - ``counters.test_count_read_meets_event``
     - a read of ERR_COUNT lands from before to after the edge on which a
       stray beat sets MISORDER, found from ``irq``
     - counter read in the cycle of its increment
   * - ``budget.test_budget_modes``
     - 24 budgeted allocations, one for each radius code and order mode,
       with rank and modulation stepping through all 16 pairs and group
       sizes 4, 6 and 12, at SNRs where most REs pass AVG. Every
       allocation of two layers or more must show TAIL, TAIL must come
       with DONE and with EXH, and the pool must be whole at the end. AVG
       and CAP are 2 and 32 at one layer, 4 and 32 at two, 8 and 64 at
       three and 16 and 96 at four. Each 4-layer allocation but the last is
       followed by a rank-1 one whose cap broadcast lowers the 4-layer REs'
       finish-by times, and a rank-1 cap of 16 left them too few turns to
       pass AVG.
     - tail rule bit-true under every radius code and order mode,
       TAIL, TAIL_COUNT
   * - ``budget.test_tail_reorder_full``
     - 600 two-layer QPSK REs at 4 dB with AVG 4 against a held sink
       until the input stalls with at least 512 REs taken. Some of the
       last 64 REs before the stall must show TAIL.
     - sink stall that fills the reorder buffer during tails
   * - ``budget.test_topup_at_completion``
     - six allocations with AVG = L at 2 to 4 layers, cap 512 and
       POOL_MAX 512, so every RE asks from dispatch. The pool is read
       every 19 cycles and must read P = POOL_MAX, B = 0 once the block
       is idle. Some context must end its search with a top-up served
       during its last turn, seen by hierarchy in the engines' top-up
       units.
     - TR1
   * - ``budget.test_tail_tie_on_llr_stream``
     - orthogonal layers with the root layer's in-phase part exactly
       between two amplitudes, so that a tail leaf ties the ML distance
       through a root bit that no earlier leaf reached. That bit's LLR
       must be 0 in the model and in every completed RE.
     - TR2
   * - ``budget.test_topup_near_finish_by``
     - one-layer allocations with B read every 7 cycles, which must stay
       0, then hard 4-layer REs with AVG 64 and cap 512, each followed by
       an allocation that broadcasts a cap of 44 to 84. Some top-up must
       be limited to the turns left, and an RE may leave no more of a
       topped-up grant unused than of a trimmed one.
     - TR3
   * - ``budget.test_tail_count_without_status``
     - scrambled REs with AVG 16 and cap 24 without status, then with
       status. TAIL_COUNT must equal CAP_COUNT, agree with the node
       total and with the LLRs, each of which the model gives at grant
       16 or 24, and follow the status stream.
     - TR4
   * - ``targets.test_reduced_*``
     - the measurements below at reduced size, in ``make test``.
       ``test_reduced_soft_ber`` is a known failure (verification note,
       Known failures).
     - throughput, latency, exactness, budgeted accuracy
   * - ``soak.test_soak_random_mix``
     - random allocations drawn per descriptor over every layer count,
       modulation, group size, order, radius code, F, clip level, AVG and
       cap, some unlimited, some long, with twin, zero, weak and
       full-scale channels and zero, scrambled and full-scale received
       vectors. Descriptors are pushed as soon as the queue may have
       room, so pushes meet a full queue and are retried. Sinks ready.
     - nothing lost, duplicated or reordered, latency, QFULL under
       traffic
   * - ``soak.test_soak_sink_stalls``
     - the same traffic against independent random stalls on both
       outputs, some long enough to fill the reorder buffer, ENABLE
       cleared at random times, then unlimited allocations without status
       while the status sink is held
     - stalls at any point, output ports independent
   * - ``soak.test_soak_idle_restart``
     - five bursts of such traffic with idle gaps of up to 10,000 cycles,
       a random POOL_MAX in range before each, a refused write out of
       range and one while an entry is held. The block must be idle with
       B = 0 and the counters right after each burst.
     - return to idle, POOL_MAX between allocations
   * - ``soak.test_soak_reset_mid_traffic``
     - resets of random length at random points of such traffic, each
       followed by new traffic. The counters must count only the traffic
       after the last reset.
     - reset in mid-traffic followed by random traffic
   * - ``soak.test_soak_stream_errors``
     - batches of up to 16 allocations pushed before their beats, with a
       random stream error (lost, repeated or swapped beat, early or
       missing ``tlast``, wrong kind, symbol or number, cut stream) in
       random allocations, a clean allocation last. ERR_COUNT and ERR
       follow the ingest view after every batch. Sinks ready, and every
       searched RE is timed from the beat that ingest took for it.
     - stream errors followed by good traffic
   * - ``soak.test_soak_latency_cap_drop``
     - a cap-11 allocation that starts right behind the last group of a
       4-layer allocation with twin columns, cap 424, whose REs the cap
       broadcast cuts
     - latency, a case found by ``test_soak_idle_restart``
   * - ``soak.test_soak_latency_cap_broadcast_burst``
     - a 3-layer 256-QAM allocation with twin columns, AVG = CAP = 512,
       that holds every context, then a cap-100 allocation whose broadcast
       cuts every searching RE at once
     - latency of the oldest cut RE, a case found by
       ``test_soak_idle_restart`` at full size
   * - ``latency.test_latency_cut_burst_rank1``
     - 72 4-layer 256-QAM REs at 0 dB without a radius, AVG = CAP = 512,
       fill all 64 contexts. The flagged beat of a rank-1 QPSK allocation
       at group 12 with cap 4 comes 48 cycles before the oldest one's own
       finish-by time, so its broadcast cuts all 64 at once. At least 64
       REs must end CUT with 8 or more nodes of their grant left, and at
       least 16 rank-1 REs must arrive one cycle apart. Sinks ready, every
       RE timed.
     - latency, 64 completions at once, REs arriving faster than the LLR
       unit takes them
   * - ``latency.test_latency_cut_burst_sink_stall``
     - both sinks held while a cap-16 broadcast cuts 64 such contexts,
       until the LLR output offers a beat and 1,500 cycles more, with no
       received vector taken meanwhile. After the release a second cap-512
       allocation follows, and a cap-8 broadcast cuts all its REs. The REs
       that arrived before the release are not timed, and every RE that
       arrived after it is.
     - latency around a sink stall, promised only while the sink is ready
   * - ``latency.test_latency_erasures_among_cuts``
     - the same cut of 64 contexts on a four-symbol allocation whose third
       symbol ends with ``tlast`` after its first group and whose fourth
       has a misordered beat after six received vectors. 30 erased REs lie
       among the cut ones, and those of the last symbol reach the LLR unit
       with the cut completions, because the broadcasting beat also closes
       the allocation.
     - latency with erasures among cut REs, SHORT, MISORDER
   * - ``latency.test_latency_cap4_behind_cap512``
     - a cap-4 allocation right behind a cap-512 one, both 4-layer 256-QAM
       at 30 dB with the recommended settings. Some cap-512 REs must still
       be inside and some cut when the cap-4 REs arrive.
     - latency across caps at high SNR
   * - ``latency.test_latency_reset_with_completions_pending``
     - reset 8 cycles after the first RE of such a cut burst leaves, with
       fewer than 16 of its REs out. A read of STATUS and a flagged beat
       are presented in the first cycle after ``rst_n`` rises, no beat may
       leave before the new traffic, and the cut burst run again must keep
       every RE within its bound and the counters right.
     - reset with completions pending, access in the first cycle after
       reset, latency after reset
   * - ``latency.test_latency_stall_stamps``
     - 12 rank-1 REs hold the egress head while the LLR sink is held for
       400 cycles. Meanwhile 84 4-layer 16-QAM REs at 0 dB without a
       radius, AVG = CAP = 512, drawn so that the model's search of each
       runs past 512 nodes, start and fill the 64 contexts with 20 waiting.
       A rank-1 allocation with cap 64 follows the release. No received
       vector may be taken in the cycle after one taken in a stalled
       cycle, and at least 42 offered ones must be held back so. Every held
       RE must end CUT or trimmed and none DONE. Only the REs that arrived
       after the release are timed, and all of them are. No context frees
       before the cap-64 broadcast, so at most 64 held REs may show an
       untrimmed grant. A known failure (verification note, Known
       failures).
     - stall stamps, finish-by times of REs taken during a stall
   * - ``latency.test_latency_densest_burst``
     - 31 rank-2 64-QAM REs at group 12, AVG = CAP = 96, whose trees run
       past 96 nodes in the model, arrive within 40 cycles while 64
       searched cap-512 REs of a 4-layer 16-QAM allocation, its last group
       cut short by ``tlast``, hold every context. The burst starts 144
       cycles after the last cap-512 beat, once every cap-512 RE has loaded,
       because a broadcast in the cycle before a load would trim that RE's
       grant. Every cap-512 RE must end
       CUT, which puts the earliest free context at least 129 cycles after
       the last burst RE, and every burst RE must end trimmed or CUT. No
       output may stall, every RE is timed, and the worst burst latency is
       logged with its margin.
     - densest burst without a stall, completions faster than the LLR
       unit takes them
   * - ``latency.test_latency_densest_burst_soft``
     - the same with 39 soft rank-2 64-QAM REs at group 12 in
       minimum-residual order, whose trees run past 96 nodes in the model
       with their own a priori bytes, which are all taken before the
       received vectors. The cap-512 REs take natural order and the burst
       starts 100 cycles after their last beat. The first 39 burst REs
       must arrive within 44 cycles, 39 or 40 burst REs must be in before
       the earliest free context, each of the 39 must wait at least 163
       cycles for it, every cap-512 RE must end CUT and each of the 39
       must end trimmed or CUT. No output may stall, and every RE is
       timed.
     - densest case of the completion path at the soft admission limit
   * - ``latency.test_latency_cap2_burst``,
       ``latency.test_latency_cap2_burst_soft``
     - 72 cap-512 REs as in ``test_latency_cut_burst_rank1`` hold every
       context until the flagged beat of a rank-2 QPSK allocation at
       group 12 in minimum-residual order with AVG = CAP = 2 cuts them, 400
       cycles after the first cap-512 received vector. At least 64 REs
       must end CUT with 8 or more nodes left. The first 32 burst REs must
       arrive within 40 cycles, every burst RE must get GRANT 2, no output
       may stall and every RE is timed. In the soft case every a priori
       byte must be taken before its RE's received vector. The worst RE
       is logged with its margin and its last LLR byte against F.
     - latency at the smallest cap, REs that reach dispatch after their
       finish-by time
   * - ``latency.test_latency_cap2_burst_group4``
     - the same at group 4. The first RE of each group waits until QR has
       taken the group ahead, so the first 32 REs may take up to 116
       cycles to arrive, 16 for each of the seven groups after the first
       and 4 for the last group's REs.
     - latency, group rule of admission (interface specification, Input
       stream)
   * - ``latency.test_latency_cap4_burst_group4``,
       ``latency.test_latency_cap4_burst_group4_soft``
     - the same with 4-layer QPSK, AVG = CAP = 4, at group 4, the first 32
       REs within 116 cycles, hard and soft
     - latency at the smallest cap with the most set-up turns, group rule
       of admission
   * - ``latency.test_latency_cap1_burst``,
       ``latency.test_latency_cap1_burst_group4``
     - the same with rank-1 QPSK, AVG = CAP = 1, at group 12 (the first 32
       REs within 36 cycles) and at group 4 (within 116 cycles)
     - latency of the densest rank-1 bursts for rotation and for QR, group
       rule of admission at group 4
   * - ``latency.test_latency_cap1_behind_soft_group``
     - a soft rank-2 QPSK group of 4 in minimum-residual order with
       AVG = CAP = 2 and its a priori bytes taken first, then a rank-1 QPSK
       allocation at group 12 with cap 1 sent right behind it. The hard
       pilots must be taken at most 6 and 20 cycles after the soft pilot,
       and all 24 hard REs before the soft group's first path is taken and
       before its first LLR byte leaves, so 64 LLR bytes are held against
       the cap-1 limit of 64. Rotation must want the soft group's first
       path in a cycle before it is offered, which the test reads on the
       nets ``la_rotate_valid`` and ``rotate_la_ready`` of ``hsd_top``
       because no port shows it. The soft allocation is one PRB, so its
       first two groups go 400 cycles ahead and must have left before the
       third. No output may stall, and every RE is timed.
     - hard cap-1 REs held in rotation behind a look-ahead path that
       comes late
   * - ``latency.test_latency_partial_hold``,
       ``latency.test_latency_partial_hold_group4``
     - one PRB of rank-1 QPSK in minimum-residual order with AVG = CAP = 1
       and sinks ready. The pilot comes right after the channel column,
       RE 1 100 cycles after the pilot and REs 2 to 11 every 15 cycles, so
       each RE joins the pilot's partial LLR beat within 16 cycles of the
       one before. At group 4 the column of each later group comes in the
       cycle before its first RE. Every beat must be taken in its planned
       cycle, RE 1 must leave in the pilot's beat, no output may stall,
       and every RE is timed and checked against the model.
     - latency of a partial LLR beat that REs keep joining, hold of 16
       cycles from the beat's first byte (interface specification, LLR
       stream)

Soft input
~~~~~~~~~~

The tests of ``test_soft.py`` need the a priori port. Every one of them
checks its LLRs and status beats against the model as above, and its
counters, ERR bits and ERR_COUNT against the ingest and a priori views.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - what it does and covers
     - requirement or review finding
   * - ``soft.test_soft_modes``
     - a soft and a hard allocation for each of 1 to 4 layers and QPSK to
       256-QAM, interleaved, across every radius code in both output
       modes, orders 0 to 2, FA and F 0 to 3, group sizes 4, 6 and 12,
       some unlimited, two a priori bytes of -128, with gaps on both input
       streams and random sink readiness
     - soft and hard allocations interleaved, every mode
   * - ``soft.test_apr_skip``
     - a flagged a priori beat that matches the third soft descriptor,
       with a hard one between, skips the first two
     - AMISORDER per skipped allocation, erased REs
   * - ``soft.test_apr_close_by_flag``
     - the next allocation's flagged beat after five beats of an open one
     - close with one event, REs with all bytes in still searched
   * - ``soft.test_apr_flag_matches_nothing``
     - flagged beats with an unknown number and with a hard descriptor's
       number, each with beats behind it, then the right allocation
     - drop until the next flagged beat, one event a beat, hard
       descriptors never pending
   * - ``soft.test_apr_early_tlast``
     - ``tlast`` on the fifth beat of a 24-RE allocation, three beats of
       the same allocation after it, then the next allocation
     - ASHORT, ZAPR, ZAPR_COUNT, drop with one event a beat
   * - ``soft.test_apr_lost_and_repeated_beat``
     - the fourth beat of one allocation lost and the third of the next
       sent twice, then a third allocation
     - wrong beat index, ZAPR, drop with one event a beat
   * - ``soft.test_apr_index_wrap``
     - one allocation of 300 a priori beats
     - beat index modulo 256
   * - ``soft.test_apr_missing_tlast``
     - the last beat without ``tlast``, then the next allocation
     - ANOTLAST, close by count
   * - ``soft.test_apr_ahead_window``
     - a priori bytes of a 60-RE and a 96-RE allocation with no received
       vector. The first is taken whole and the second up to its last
       beat whose REs lie below sequence number 64, then the stream must
       stay stalled for 1,000 cycles until the received vectors come.
     - window of 64 REs, a source that holds its received vectors stalls
   * - ``soft.test_apr_behind_limit``
     - received vectors of a 96-RE allocation with no a priori bytes.
       Exactly 32 are taken and the stream stays stalled for 1,000 cycles
       until the a priori bytes come.
     - 32-RE limit, a source that holds its a priori bytes stalls
   * - ``soft.test_decoder_stall``
     - a pause of 1,000 cycles a third into the a priori bytes of a cap-128
       soft allocation, with 36 REs of a cap-64 hard allocation behind it.
       Some hard received vectors must come in before the stream resumes.
       A known failure (verification note, Known failures).
     - SI3: no RE cut, every RE timed from the later beats
   * - ``soft.test_extrinsic_clip``
     - a priori bytes of 127 at CLIP 127 and of 80 at CLIP 64, F = FA = 3,
       all agreeing with the sent bits. Some extrinsic LLRs below the clip
       level must agree with L_A while ``|L_A| + |L_E|`` passes the clip.
     - SI1: the clip acts on L_E, not on L_D
   * - ``soft.test_skip_on_input_stream``, ``soft.test_skip_on_apr_stream``
     - the first of three equal soft allocations skipped on the input
       stream, and a soft allocation skipped on the a priori stream, each
       sent whole on the other stream
     - SI2: erased REs, MISORDER or AMISORDER, the other stream keeps
       going
   * - ``soft.test_erased_soft_re``
     - 528 soft REs with strong a priori LLRs, then ``tlast`` on a received
       vector in the first symbol of two soft allocations, POST 0 and 1,
       with the a priori bytes 600 cycles late. The bytes of every erased
       RE must come in after the early ``tlast``, and the filler RE that
       held its slot before must have had nonzero bytes.
     - SI4: erased soft REs leave zeros, also in reorder slots that held
       a priori bytes, and wait for their bytes
   * - ``soft.test_reset_apr_traffic``
     - reset while both streams carry a soft allocation. A read of
       ZAPR_COUNT and a priori beats are presented in the first cycle
       after ``rst_n`` rises. No beat may be taken before ENABLE and a
       push, and the stale beats of the old allocation are dropped, one
       AMISORDER event each.
     - SI2: reset under traffic on the a priori port, access in the
       first cycle after reset
   * - ``soft.test_sign_rules``
     - 4-layer 16-QAM at 6 dB with a priori LLRs at mutual information
       0.9, POST 1 and 0, and a hard allocation. Every a posteriori LLR
       must agree with HARD, and some extrinsic ones must not.
     - SI5: sign rule on L_D and on the hard bits in both modes
   * - ``soft.test_post_without_soft``
     - a push with POST and without SOFT, then DESC1 read back with SOFT,
       POST and FA, then a soft allocation with POST
     - push check, BADDESC, DESC1 fields

The second review of the soft-input rules has one test per finding in
``test_soft_review.py``, checked like the soft tests above. The sizes are
the smallest at which each case still holds.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - what it does and covers
     - requirement or review finding
   * - ``soft_review.test_apr_skip_behind_window``
     - a soft allocation of 144 REs (L = 1, QPSK) lost on the a priori
       stream, whose next soft allocation's flagged beat carries RE 144
       while RE 0 is the oldest unreleased one. Expects one AMISORDER,
       every RE of the lost allocation erased, the next one correct, and
       the drain within the cycle watchdog.
     - a skip behind the window must not deadlock
   * - ``soft_review.test_apr_close_behind_window``
     - a soft allocation of 204 REs whose a priori beats stop after the
       one that completes RE 50, then the next allocation's flagged beat
       (RE 204). Expects one AMISORDER, REs 56 on erased, REs 0 to 55
       and the next allocation correct.
     - a close behind the window must not deadlock
   * - ``soft_review.test_apr_skip_on_both_streams``
     - the 144-RE case with the lost allocation skipped on the input
       stream too, so its erased REs still wait for their bytes. Expects
       one MISORDER and one AMISORDER.
     - the same deadlock with erased REs
   * - ``soft_review.test_released_res_keep_finish_by``
     - 96 hard REs at A = C = 128 and 10 dB, 4 layers, 256-QAM, then a
       soft allocation whose a priori bytes come 3,000 cycles after its
       first received vector, with hard REs still in flight when the wait
       begins. Every hard RE must leave within 712 cycles of its last
       beat.
     - released REs keep their finish-by time during an a priori wait
   * - ``soft_review.test_one_apr_beat_completes_many_res``
     - 60 scrambled hard REs at A = C = 512 and 0 dB keep the contexts
       busy, then a soft allocation of 36 REs at L = 1 and QPSK (cap 64)
       has its a priori bytes held until 31 received vectors wait and sent
       back to back, eight REs to a beat. Every RE is timed from the later
       of its own beats and the a priori beats ahead of it.
     - REs completed by one a priori beat keep the latency bound
   * - ``soft_review.test_zero_diagonal_soft``
     - twin channel columns in soft allocations with POST 0 and 1 and
       random a priori LLRs, and with POST 1 and every a priori LLR at
       zero. Every RE must match the model, ZDIAG must be set, and some
       zero-diagonal layers must have nonzero LLRs.
     - zero-diagonal layers of a soft RE follow the LLR rules
   * - ``soft_review.test_apr_lost_run_of_beats``
     - L = 4 and 256-QAM with a priori beats 10 to 25 lost, so the next
       beat's index matches the expected one in its low four bits.
       Expects one AMISORDER for the wrong index, ZAPR from RE 5 on, one
       AMISORDER for each later beat, and the next allocation correct.
     - beat index, compared on all eight bits
   * - ``soft_review.test_symbol_cost_width``
     - 2-layer 256-QAM REs, unlimited, every a priori byte at +-127, FA 0,
       ``nv_m`` 4,095, ``nv_e`` 15 and channel columns that give a group
       exponent of 4, so every bit costs 2^24 - 1. HARD must be a point of
       smallest integer metric found by exhaustive enumeration, and at
       least one RE must change its point when the symbol cost wraps at
       26 bits.
     - 27-bit symbol cost
   * - ``soft_review.test_single_soft_allocation``
     - one soft allocation of 12 a priori beats alone in the queue, its a
       priori beats sent before its received vectors. Every beat must be
       taken, and ``s_axis_apr_tready`` must stay low from the cycle after
       the last one.
     - a soft descriptor stays pending until its last a priori beat
   * - ``soft_review.test_apr_lost_flag``
     - the flag of a soft allocation's first a priori beat cleared, then
       two hard allocations. While they are held, no LLR beat may leave,
       ERR must read AMISORDER alone, ERR_COUNT one event per dropped beat
       and ``irq`` high. A later soft allocation's flagged beat then skips
       the lost one, whose REs leave erased, and everything else leaves
       correct.
     - a lost flagged beat is reported and holds the block until a later
       flagged beat matches

``test_soft_gap.py`` holds the cases that the acceptance list of soft input
needs beyond the two modules above, checked the same way.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - what it does and covers
     - requirement
   * - ``soft_gap.test_soft_codes_distinct``
     - every radius code with POST 0 and 1 at 4 layers and 64-QAM, orders
       0 to 2, with hard allocations of every rank between them, each
       allocation starting before the one ahead of it has left. Each soft
       allocation must hold an RE whose model result changes under every
       other radius code, every other order and the other output mode.
       Codes 2 and 3 are exempt from each other, because the detection
       algorithm note gives them the same results.
     - every radius code, order and output mode, with a check that a
       setting taken wrongly fails
   * - ``soft_gap.test_apr_close_with_skip_and_no_match``
     - a flagged beat inside an open a priori allocation that skips the
       next soft descriptor, then one that matches no descriptor with two
       beats behind it. Expects six AMISORDER events and the erased REs
       of the interface specification.
     - ERR_COUNT of 1 + k for a close with skips, two for a close with no
       match
   * - ``soft_gap.test_apr_ahead_window_hard_between``
     - soft, hard and soft allocations of 24, 24 and 60 REs with no
       received vector. The last one may be taken only up to RE 16, because
       the hard REs count in the sequence numbers.
     - window of 64 REs over hard REs
   * - ``soft_gap.test_apr_behind_limit_hard_behind``
     - a soft allocation of 12 REs with its a priori bytes held, and a hard
       allocation of 48 REs behind it. Exactly 32 received vectors are
       taken and nothing leaves until the a priori bytes come.
     - 32-RE limit with hard REs held behind a soft one
   * - ``soft_gap.test_apr_error_bits_irq``
     - ASHORT with two beats dropped behind it, and ANOTLAST, with ERR_EN
       at 0, so ``irq`` must stay low. Each of the three bits then raises
       ``irq`` alone when enabled and drops it when cleared by a write of
       one, which leaves the other bits set.
     - ERR_EN and W1C clear of AMISORDER, ASHORT and ANOTLAST
   * - ``soft_gap.test_apr_and_input_errors_one_cycle``
     - a stray received vector and a stray a priori beat taken in one
       cycle while a soft descriptor is pending. ERR_COUNT must read 2 and
       ERR must hold MISORDER and AMISORDER.
     - error events of both input streams in one cycle add up
   * - ``soft_gap.test_apr_flag_meets_push``
     - the flagged a priori beat of a soft allocation taken at the edge
       that completes its own push, with an earlier soft allocation
       pending. The beat matches none and is one AMISORDER event, and the
       earlier allocation is not skipped.
     - a flagged beat and a push in one cycle
   * - ``soft_gap.test_apr_most_negative_byte``
     - a priori bytes of -128 on half of the bits sent as one, POST 0 and
       1, F = 2 and FA = 3. Each allocation must hold an RE whose model
       result would change if -128 were read as it stands.
     - -128 is read as -127, with a check that a misread fails
   * - ``soft_gap.test_erased_inside_ashort``
     - ``tlast`` on the received vector of RE 15 of 24 and on the sixth a
       priori beat. REs 12 to 15 carry ZAPR, REs 16 to 23 are erased
       without ZAPR, and ZAPR_COUNT reads 4.
     - an RE erased on the input stream carries no ZAPR
   * - ``soft_gap.test_reset_apr_first_cycle``
     - reset in the middle of a soft allocation on both streams, then a
       flagged a priori beat with the old allocation number and the
       descriptor writes and push of a new soft allocation, all from the
       first cycle after ``rst_n`` rises. ``s_axis_apr_tready`` is sampled
       every cycle and must stay low until CTRL.ENABLE is written, and the
       beat must be taken in the cycle after the write.
     - SI2: access in the first cycle after reset on the a priori port,
       no beat taken with ENABLE at 0
   * - ``soft_gap.test_sign_rule_extrinsic``
     - extrinsic allocations at 6 dB with a priori LLRs at mutual
       information 0.9 and F above, equal to and below FA. Where an LLR is
       below the clip level, ``L_D = L_E + LA_F`` is rebuilt and must carry
       the sign of HARD, and some of those LLRs must differ in sign from
       HARD.
     - SI5: sign rule on L_D in extrinsic mode

Look-ahead
~~~~~~~~~~

``test_latency_soft.py`` holds the directed soft cases at the smallest
cap, one test for each L of 2, 3 and 4, group of 4, 6 and 12 and order
mode, named ``test_soft_capL_groupG_ORDER`` with ORDER ``natural``,
``sorted`` or ``residual``. Each case is set up as
``latency.test_latency_cap2_burst_soft``. 72 cap-512 REs hold every
context until the flagged beat of a soft QPSK allocation of 36 REs with
AVG = CAP = L cuts them, 400 cycles after the first cap-512 received
vector, and the burst's a priori bytes are offered from its push on. We
require:

* at least 64 cap-512 REs end CUT with 8 or more nodes left;
* every a priori byte of the burst is taken before its RE's received
  vector;
* the first 32 burst REs arrive within the span that one beat a cycle and
  one QR group every 16 cycles allow, that is
  ``(31 div G) max(16, G + L) + 31 mod G`` cycles;
* every burst RE gets GRANT L, no output stalls, and every RE is timed
  and within ``4 C + 200`` cycles of the later of its last beats on the two
  streams.

Each case logs its worst burst latency with its margin and appends it to
``latency_soft.csv`` in its build folder.

``test_soft_lookahead.py`` holds the other top-level tests of the
look-ahead unit. Every RE is checked against the model and timed as
above.

Look-ahead unit
~~~~~~~~~~~~~~~

The look-ahead unit has a testbench of its own in ``dv/unit/lookahead``
(``make unit-lookahead``). Its QR driver takes a record only in a cycle
with ``la_qr_free`` high, at most one group every 16 of QR's steps, and
writes on QR's own steps after the take: the natural order at step 0, the
channel part at step 6, the sorted order at step 34 and the
minimum-residual order at step 83. A step is one cycle, and in
``random_paths`` QR's output stalls hold every step for 1 to 7 cycles.
Orders due in one cycle go out one a cycle, minimum-residual first. The
lower triangle of G and the order entries above L carry random values,
which the unit must ignore.

The ingest driver offers every RE of a soft group with L >= 2 in order
with random gaps, erased ones included, and keeps at most
``LA_PATH_DEPTH`` REs taken and not yet popped, as ingest's staging does.
The rotation monitor pops paths with random readiness and compares every
path with the model's path of the same RE (``seq``, and levels L-1 to 1),
and a token's path with zero.

The testbench also checks these rules in every cycle:

* ``la_qr_free`` is low whenever ``LA_RECORDS`` records are taken that
  cannot have been freed yet. A record can be freed only after its last RE
  is taken and its order is written.
* An RE that needs a record is taken no earlier than the cycle in which
  its record's channel part is written.
* A searched RE's path leaves after its record's order is written.

Every test ends with every path popped and ``la_qr_free`` high.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - what it does and covers
     - requirement or review finding
   * - ``soft_lookahead.test_lookahead_late_apr_natural``, ``_sorted``,
       ``_residual``
     - two groups of 4-layer QPSK soft REs at group 12 with cap 4. The a
       priori beat that carries REs 10 and 11 is held until 300 cycles
       after the group's pilot beat, more than the 111 cycles in which a
       group leaves QR while its outputs are ready. Both REs must have
       their received vectors in before that beat, and the scoreboard must
       time them from the a priori beat, within ``4 C + 200``. No output
       may stall.
     - a soft RE whose a priori bytes arrive after its group has left QR
   * - ``soft_lookahead.test_lookahead_hard_unchanged``
     - seven allocations, hard and soft in turn, of every rank and order
       mode, sent at line rate on both streams, then sent again after a
       reset with every soft a priori byte negated. The soft allocations
       have AVG = CAP = L, so their node use does not depend on the a
       priori bytes, and run at 5 dB with F = 0, so their LLRs do. Both
       runs must take every beat on both streams in the same cycle from
       the first beat. Every hard RE must leave with the same LLRs, the
       same status beat and its LLR bytes in the same cycles, every soft
       allocation must change its LLRs, and every RE keeps its bound.
     - hard REs see no change from the look-ahead unit (reading below)
   * - ``soft_lookahead.test_lookahead_short_group``
     - a soft allocation of nine symbols of two groups of 12 (4-layer QPSK,
       minimum-residual order), each symbol ending with ``tlast`` after RE 5
       of its first group. RE 11, the last RE of a group that QR took, is
       erased, and the second group never reaches QR. Two soft allocations
       at group 4 and 6 follow. The ingest view must give nine SHORT
       events, ERR must read SHORT alone and ERR_COUNT 9, RE 11 of every
       symbol must leave with ERAS, and every searched RE must match the
       model. Nine cut groups are more than the unit's eight records, so a
       record that is not freed by its erased last RE hangs the test.
     - LA4
   * - ``soft_lookahead.test_lookahead_records_full``
     - a soft allocation of 60 REs, 4-layer 16-QAM at group 4 in
       minimum-residual order, whose a priori beat of RE 3 is held until
       the input has taken no beat for 200 cycles. REs 0 to 2 must have
       left by then, so the REs waiting from RE 3 on cover at least nine
       groups. ``qr_la_take`` must have risen exactly ``LA_RECORDS`` times
       and ``la_qr_free`` must be low through the 200 cycles, and no take
       may come in a cycle with ``la_qr_free`` low. After the release
       every RE leaves and matches the model, with 15 takes in all. The
       two signals are those of the records handshake of the architecture
       note, and the test fails on a design without them.
     - LA3, QR's acceptance held by a full record store
   * - ``soft_lookahead.test_lookahead_line_rate_group4``
     - four back-to-back soft allocations of 12 PRBs and two symbols,
       4-layer 256-QAM at group 4 with the recommended settings, both
       input streams always valid and the sinks always ready. The
       sustained rate between the first beats of the second and fourth
       copies must be at most 4.19 cycles per RE, every RE must be timed
       and match the model, and no take may come without a free record.
       The cycles without a free record are logged.
     - LA3 at line rate, no deadlock

   * - ``lookahead.random_paths``
     - 120 random groups of 1 to 12 REs at 2 to 4 layers, every
       modulation and order mode, random exponents, with erased REs, groups
       cut short and groups that never reached QR, gaps on every port and
       QR output stalls
     - bit-true paths, nothing lost or reordered
   * - ``lookahead.sizes_modulations_modes``
     - one group for each of L = 2 to 4, QPSK to 256-QAM and the three
       order modes, and every combination must have a checked path
     - every size, modulation and order mode
   * - ``lookahead.full_scale_z``
     - channel parts of one LSB (sh = 15) with y at full scale on every
       antenna, at every size and modulation, and for each size H = -1
       and y = -2^15 in every part, where z 2^sh must reach 2^48
     - LA5: z 2^sh at its largest
   * - ``lookahead.every_exponent``
     - channels whose largest part gives each exponent sh from 0 to 15, at
       L = 2 to 4
     - every normalization of Hn and z
   * - ``lookahead.extreme_apriori``
     - a priori bytes of -128, -127 and 127 only, all zero, and ZAPR REs
       whose bytes are random and must be read as zero
     - near-certain and zero a priori, ZAPR
   * - ``lookahead.zero_diagonal``
     - two equal columns, a zero column and an all-zero channel in every
       order mode
     - zero diagonal
   * - ``lookahead.earlier_mismatches``
     - the 34 REs of ``dv/tests/cases/lookahead_paths.txt``, whose paths
       differed from the model on the first chain RTL, one group each. Most
       have two equal columns and a curvature of zero at the level that
       differed, two a full-rank channel with a near tie at the root or
       every prior weight saturated.
     - bit-true paths at alpha near zero and near ties
   * - ``lookahead.records_full``
     - 12 groups with every RE held back. The first ``LA_RECORDS`` takes
       must come 16 cycles apart, ``la_qr_free`` must then stay low, and
       the ninth take must follow the first group's last RE. Takes then
       use records 0 to 7 in turn.
     - LA3: records held to the limit with QR's acceptance waiting
   * - ``lookahead.path_fifo_full``
     - rotation stalled until ``LA_PATH_DEPTH`` REs are taken, then 100
       cycles more with a path offered and one more RE offered and not
       taken, then released
     - path FIFO full
   * - ``lookahead.late_min_residual_order``
     - minimum-residual groups of 4 REs, each followed by natural groups.
       At least five minimum-residual orders must arrive after the next
       group's channel part and order, and at least five such groups must
       have an RE taken before their order is written.
     - LA1, LA2: order after later groups' channel parts, intake before
       the order
   * - ``lookahead.erased_last_closes``
     - 24 groups whose last RE is erased, whose REs are erased from a
       random RE on, or which are erased whole, three times as many as the
       records
     - LA4: erased tokens close records
   * - ``lookahead.groups_without_record``
     - 12 groups with records alternating with 12 groups of erased REs and
       no last RE, which get no record
     - tokens of a group that never reached QR
   * - ``lookahead.reset_mid_traffic``
     - reset 150 cycles into random traffic, with ``la_qr_free``,
       ``la_ingest_ready`` and ``la_rotate_valid`` low in reset. A token,
       a group for QR and a ready rotation are offered from the first cycle
       after reset, ``la_qr_free`` must be high two cycles after it and the
       first take gets record 0.
     - reset in mid-traffic, access in the first cycle after reset
   * - ``lookahead.rate``
     - 16 groups of 12 REs in natural order, the first eight records
       written before the REs start, at L = 4 with 256-QAM and at random
       sizes. 192 REs must be taken, and their paths must leave, within
       2 cycles per RE.
     - one RE every 2 cycles

Measurements
------------

``make measure`` runs ``test_measure.py`` and ``make test`` runs the same
checks at reduced size in ``test_targets.py`` (``test_reduced_throughput``
and so on). Every run uses the
recommended settings of the interface note (ORDER 2, RADIUS 4, F 3,
CLIP 127, AVG 64, CAP 512), except where the method names another. Each
figure is printed with its target and the size it was taken at, a reduced
run says so, and the test fails when a target is missed.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - method
     - target
   * - ``test_throughput``
     - four back-to-back copies of a two-symbol allocation at 4 layers and
       256-QAM, at 10, 20 and 30 dB and group sizes 4 and 12, with the
       source always valid and the sink always ready. The cycles between
       the first input beats of copies 2 and 4 are divided by the REs of
       two copies. The cycles from the first input beat to the last LLR
       beat of copy 1, with copy 2 behind it, are printed beside it.
       52 PRBs, reduced 12, because a shorter window holds too few groups
       of 12 for the figure to settle.
     - 4.19 cycles per RE
   * - ``test_throughput_one_allocation``
     - one allocation as above with nothing before or behind it. The
       cycles from its first input beat to its last LLR beat are divided
       by its REs. 52 PRBs, reduced 12, and it runs in ``make measure``
       only.
     - 4.19 cycles per RE
   * - ``test_latency``
     - every RE of the throughput runs, from its received vector to its
       last LLR byte. With ``HSD_MEASURE_WAITS=1`` the runs also log how
       long the REs spend in each stage, timed from the handshakes out of
       ingest, into and out of the dispatcher and into the reorder buffer.
     - 4 x cap + 200 cycles
   * - ``test_exactness``
     - unlimited search with radius 0, for 4-layer 16-QAM at 8 dB and
       2-layer 64-QAM at 14 dB and 256-QAM at 20 dB, two symbols of
       20 PRBs, reduced 2. Hard decisions are compared with
       ``ml_exhaustive``, where a zero LLR passes only on an exact tie,
       and LLRs with ``maxlog_float`` scaled by 2^F and clipped.
     - every RE, 99% within one LSB
   * - ``test_budgeted_ber``, ``_group6``, ``_group12``
     - 4 layers, 64-QAM, 20 dB, two symbols of 84 PRBs (2,016 REs),
       reduced 16 PRBs, at group size 4, 6 and 12. Unlimited BER comes
       from the model on the same REs with the same settings, and a draw
       in which unlimited search makes no bit error fails. Each run is one
       draw, chosen by the seed, and logs its error counts on a line of
       its own so that draws can be pooled.
     - within 15% of unlimited
   * - ``test_soft_throughput``
     - the throughput runs with SOFT set, FA 3 and a priori LLRs at mutual
       information 0.5, both input streams always valid. The figure is
       taken from the first beats on the input stream as in
       ``test_throughput``.
     - 4.19 cycles per RE
   * - ``test_soft_latency``
     - every RE of the soft throughput runs, from the later of its own last
       beats on the two streams and the last a priori beat of every RE
       ahead of it
     - 4 x cap + 200 cycles
   * - ``test_soft_exactness``
     - the exactness runs with SOFT and POST set and a priori LLRs at
       mutual information 0.5. HARD must be a point of smallest integer
       metric, with the a priori costs of the detection algorithm note,
       over an exhaustive enumeration of the RE's quantized R and ``yh``.
       A nonzero LLR must have the sign of HARD, and a zero LLR passes only
       where the points of smallest metric differ in that bit. The LLRs
       are compared with ``maxlog_apriori_float`` scaled by 2^F and
       clipped.
     - every RE, 99% within one LSB
   * - ``test_soft_ber``, ``_group6``, ``_group12``
     - the budgeted BER runs with SOFT set, extrinsic output and a priori
       LLRs at mutual information 0.5. The a posteriori BER is taken from
       HARD, the unlimited one from the model with the same a priori
       bytes, and the extrinsic mutual information of both is logged.
     - within 15% of unlimited

Cover points
------------

Each cover point below is reached by the named test, which logs it or
asserts it.

* Reorder buffer full: input stalled with at least 512 REs taken
  (``test_reorder_full``).
* Every layer count with every modulation (``smoke``).
* EXH, CAPL, CUT and DONE endings (``test_dr2_slot_wait``,
  ``test_dr9_budget_above_supply``, ``smoke``).
* Trimmed grant, below the pool's offer (``test_dr9_budget_above_supply``).
* Grant above the average budget (``test_pool_borrowing_hard_res``).
* TAIL with DONE and with EXH under every radius code
  (``test_budget_modes``).
* A top-up limited by the finish-by time (``test_topup_near_finish_by``).
* ZDIAG set in natural and sorted order (``test_zero_diagonal``).
* A zero R diagonal leaving QR, the checker's ``zero_diagonal_cover``
  (``test_qr.test_directed`` in natural and sorted order,
  ``test_qr.test_mr_zero_diagonal`` in minimum-residual order).
* LLR of one step from a rounded near tie (``test_dr8_near_tie``).
* Partial LLR beat between and inside symbols (``test_partial_flush_*``).
* A partial LLR beat that an RE joins every 15 cycles, sent 16 cycles after
  its first byte (``test_latency_partial_hold``,
  ``test_latency_partial_hold_group4``, and ``hold_counts_from_first_byte``
  in ``make unit-egress``).
* Bursts at group 4 whose groups arrive at QR's rate, each group's first RE
  held until QR has taken the group ahead (``test_latency_cap*_group4*``,
  and ``group_waits_for_qr`` in ``make unit-ingest``).
* Erased REs in the middle and at the end of an allocation
  (``test_lost_and_surplus_beat``).
* Set and W1C clear on one edge (``test_w1c_set_wins``).
* APB access and input beat in the first cycle after reset
  (``test_access_first_cycle``).
* Every radius code, budgeted and unlimited, and each adaptive code
  changing a result against fixed clipping (``test_radius_codes``).
* A single-leaf RE under every adaptive code (``test_dr5_first_leaf_anchor``).
* Radius code changed between overlapping allocations
  (``test_radius_change_busy``).
* Order 0, 1 and 2 changed while received vectors wait on QR
  (``test_order_change_busy``).
* SHORT on a received vector, on a last column and in the last symbol,
  NOTLAST inside and at the end of an allocation, a skipped descriptor
  (``test_counters_after_errors``).
* More than 16 groups erased after their columns arrived
  (``test_dr6_erased_groups_free_entries``).
* A refused push on a full queue counted twice in ERR_COUNT
  (``test_counters_after_errors``).
* A dropped beat with ``tlast``, before a flagged beat and inside an
  allocation (``test_dropped_tlast``).
* A close with one skip, with three skips, with a drop, and after dropping
  (``test_close_by_later_descriptor``, ``test_skip_several``,
  ``test_close_after_dropping``).
* A push, a POOL_MAX write, a STATUS read and an ERR_COUNT read in the
  cycle of the change they meet (``test_push_meets_completion``,
  ``test_pool_max_meets_completion``, ``test_count_read_meets_event``).
* A beat in the cycle of each CTRL.ENABLE write
  (``test_enable_meets_beat``).
* A top-up request waiting on an empty pool and a trimmed grant, as the
  dispatcher's checker sees them (``c_topup_refused_empty``,
  ``c_grant_trimmed``, ``make unit-dispatch``).
* The switch of an RE to its tail (``tail_switch_cover``), the switch right
  after the first leaf with A = L (``tail_switch_first_leaf_cover``,
  ``test_engine.tail_after_first_leaf``), the switch while the context's
  top-up request waits (``tail_switch_topup_asked_cover``) and a tail node
  below the base that the tail turns away (``tail_failed_node_cover``), in
  the engine's tail checker (``make unit-engine``).

Soft input adds these cover points, all in ``test_soft.py`` unless named:

* Soft and hard allocations interleaved at every layer count and
  modulation, every radius code with POST 0 and 1, orders 0 to 2 and FA
  0 to 3 (``test_soft_modes``).
* An a priori byte of -128 (``test_soft_modes``).
* A skipped soft allocation, two at once with a hard one between
  (``test_apr_skip``), and a skip on each stream alone
  (``test_skip_on_input_stream``, ``test_skip_on_apr_stream``).
* A close by a flagged beat with an RE split across the last beat taken
  (``test_apr_close_by_flag``).
* A flagged beat that matches no pending soft descriptor, and one that
  matches a hard descriptor (``test_apr_flag_matches_nothing``).
* ASHORT with ZAPR REs and beats dropped while nothing is open
  (``test_apr_early_tlast``), ANOTLAST (``test_apr_missing_tlast``).
* A lost and a repeated a priori beat, and a beat index past 255
  (``test_apr_lost_and_repeated_beat``, ``test_apr_index_wrap``).
* The a priori stream held at the window, and the input stream held at
  nine groups, 36 REs at group 4, by the look-ahead records
  (``test_apr_ahead_window``, ``test_apr_behind_limit``).
* Time stopped by an RE that waits for a priori bytes alone, with a hard
  allocation behind it (``test_decoder_stall``).
* A soft RE erased on the input stream that waits for its bytes
  (``test_erased_soft_re``).
* Reset with both streams busy, and an a priori beat and an APB access
  in the first cycle after it (``test_reset_apr_traffic``).
* An extrinsic LLR whose sign differs from the hard bit
  (``test_sign_rules``).
* A refused push of POST without SOFT (``test_post_without_soft``).
* Hard REs whose received vectors came in during a decoder stall
  (``test_decoder_stall``).

``test_soft_gap.py`` asserts these:

* Each radius code, order and output mode of a soft allocation changing
  a result against every other setting (``test_soft_codes_distinct``).
* A close with one skip and a close that matches nothing on the a priori
  stream (``test_apr_close_with_skip_and_no_match``).
* The a priori stream held at the window with a hard allocation inside it
  (``test_apr_ahead_window_hard_between``), and the input stream held at 32
  REs with hard REs among them (``test_apr_behind_limit_hard_behind``).
* Each a priori error bit raising ``irq`` alone and cleared alone
  (``test_apr_error_bits_irq``).
* MISORDER and AMISORDER in one cycle
  (``test_apr_and_input_errors_one_cycle``).
* A flagged a priori beat taken at the edge of its own push
  (``test_apr_flag_meets_push``).
* An a priori byte of -128 that changes a result against a raw reading
  (``test_apr_most_negative_byte``).
* An RE erased on the input stream inside the ZAPR range of an ASHORT
  (``test_erased_inside_ashort``).
* An a priori beat and a push in the first cycle after reset, with
  ``s_axis_apr_tready`` low until ENABLE (``test_reset_apr_first_cycle``).
* An extrinsic LLR below the clip level whose sign differs from HARD while
  the rebuilt L_D agrees (``test_sign_rule_extrinsic``).

The engine's checker adds cover properties on the search. The engine
testbench (``make unit-engine``) hits every one of them. The third column
comes from the per-test data of ``make coverage``, where every one means
every top-level module but ``test_reset_x``.

================================ ============================================ ================================
cover property                   event                                        top-level tests that hit it
================================ ============================================ ================================
``column_skip_cover``            a selection clears the flag of a column with  every one
                                 symbols left, because its minimum fails the
                                 base and its own threshold
``row_skip_cover``               the same for a row                           every one
``pending_skip_cover``           a pending node fails and the next candidate  all but ``test_flow``
                                 of its level takes its place (Skip)
``failed_leaf_cover``            a leaf that fails its test                   every one
``finish_by_cut_cover``          a turn cut at the finish-by time             ``test_budget``, ``test_counters``,
                                                                              ``test_modes``, ``test_review``
``distance_tie_cover``           a passing leaf with d equal to D             ``test_budget``, ``test_mixed``,
                                                                              ``test_review``
``first_leaf_arms_cover``        the first leaf arms the spheres              ``test_budget``, ``test_modes``,
                                                                              ``test_review``, ``test_targets``
``new_ml_sets_cover``            a new ML point sets a sphere                 ``test_budget``, ``test_modes``,
                                                                              ``test_targets``
``counter_babai_sets_cover``     a counter-Babai point sets a sphere          ``test_budget``, ``test_modes``,
                                                                              ``test_targets``
``tie_leaf_stays_armed_cover``   a bound equal to D leaves a sphere armed     ``test_budget``
``older_offer_cover``            the completion offer moves to an older       not measured
                                 record before its grant
================================ ============================================ ================================

Cover properties
----------------

The bound checkers carry cover properties, and ``make coverage`` fails on
any that is never hit. Those of the dispatcher, the LLR unit and its
arbiter, egress, the reorder buffer and the error kinds of allocation
control are written on the unit's port signals, and a count that they need
is rebuilt from the ports in the checker. Those of ingest, rotation and the R store and the queue cover of
allocation control read internal state. The column on the right names the
test modules whose runs hit each point in ``make coverage``, top-level
modules by name and unit testbenches as units. Every top-level module means
all of them but ``reset_x``, which only resets the block.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - checker, property
     - reached when
     - hit by
   * - dispatch ``c_rank1_during_rank4``
     - a rank-1 RE is loaded within 16 cycles of a rank-4 load, so while
       that RE is still in its engine
     - ``budget``, ``mixed``, unit ``dispatch``
   * - dispatch ``c_rank2_during_rank4``
     - the same for a rank-2 RE
     - ``budget``, ``counters``, ``flow``, ``mixed``, ``modes``, ``review``,
       ``targets``, unit ``dispatch``
   * - dispatch ``c_qm_change_during_rank4``
     - an RE of another modulation is loaded while a rank-4 RE is searching
     - every top-level module but ``regs`` and ``reset``
   * - dispatch ``c_slots_all_reserved``
     - all 512 reorder slots are reserved and the input waits
     - ``budget``, ``flow``, ``review``, unit ``dispatch``
   * - rob ``c_rob_full``
     - all 512 slots hold a record
     - ``budget``, ``flow``, ``review``, unit ``rob``
   * - dispatch ``c_grant_trimmed``
     - a budgeted RE is dispatched with a grant below its average budget
       (the dispatcher designer's, on the checker's pool step)
     - ``budget``, ``counters``, ``modes``, ``review``, unit ``dispatch``
   * - dispatch ``c_topup_refused_empty``
     - a top-up is asked for while P after the credit and the dispatch is 0
       (the dispatcher designer's, on the checker's pool step)
     - every top-level module but ``counters`` and ``smoke``, unit
       ``dispatch``
   * - dispatch ``c_topup_short``
     - a top-up is served below the need of its engine
     - every top-level module but ``counters`` and ``smoke``, unit
       ``dispatch``
   * - dispatch ``c_credit_dispatch_topup``
     - a credit, a load and a top-up in one cycle
     - every top-level module but ``regs``, ``reset`` and ``smoke``, unit
       ``dispatch``
   * - dispatch ``c_cap_broadcast_at_load``
     - a cap broadcast in the cycle of a load
     - ``flow``, ``mixed``, ``modes``, ``review``, ``targets``, unit
       ``dispatch``
   * - dispatch ``c_erase_passed``
     - an erased RE is handed to the LLR unit
     - ``review``, ``counters``, unit ``dispatch``
   * - dispatch ``c_idle_short``
     - the pool is at rest below POOL_MAX, with nodes spent past A
     - unit ``dispatch`` (the top-level modules were not measured)
   * - dispatch ``c_short_clamp``
     - returns exceed the shortfall, so the clamp at the ceiling drops some
     - unit ``dispatch`` (the top-level modules were not measured)
   * - llr ``c_completions_meet``
     - two or more engines offer a completion in one cycle
     - every top-level module, unit ``llr``
   * - llr ``c_age_over_index``
     - a grant passes over a lower requester whose offer in the cycle before
       was younger
     - unit ``llr`` (the top-level modules were not measured)
   * - llr ``c_erase_meets_completion``
     - an erasure and a completion are offered in one cycle
     - ``counters``, ``review``, unit ``llr``
   * - llr ``c_counter_never_reached``
     - a completion is taken with a bit whose counter distance is DMAX
     - every top-level module, unit ``llr``
   * - llr ``c_searched_zero_llr``
     - a searched RE's record holds a zero LLR, an exact tie
     - ``budget``, ``mixed``, ``review``, unit ``llr``
   * - llr ``c_erased_record``
     - an erased RE's record is written
     - ``counters``, ``review``, unit ``llr``
   * - llr_arb ``c_wrap_granted``
     - a grant goes to an offer that is older than a valid offer of a lower
       age value, across the wrap of the age
     - unit ``llr`` (the top-level modules were not measured)
   * - llr_arb ``c_oldest_overtaken``
     - the oldest offer not granted in the cycle of a grant is overtaken in
       the next cycle by an older offer
     - unit ``llr`` (the top-level modules were not measured)
   * - llr_arb ``c_full_wait``
     - an offer that is the oldest in the cycle of another offer's grant and
       in the next cycle is granted two cycles later
     - unit ``llr`` (the top-level modules were not measured)
   * - egress ``c_partial_flush``
     - a partial LLR beat leaves before the end of its allocation
     - every top-level module but ``regs``, unit ``egress``
   * - egress ``c_llr_sink_stall``
     - the LLR sink stalls while status beats leave
     - ``budget``, ``flow``, ``reset``, unit ``egress``
   * - egress ``c_stat_sink_stall``
     - the status sink stalls while LLR beats leave
     - ``flow``, unit ``egress``
   * - egress ``c_read_retried``
     - a reorder read is retried
     - every top-level module, unit ``egress``
   * - egress ``c_time_stopped``
     - an output stall stops the time base
     - ``budget``, ``counters``, ``flow``, ``reset``, ``review``, unit
       ``egress``
   * - rob ``c_read_retried``
     - a write and a read meet on one bank, so the read is retried
     - every top-level module, unit ``rob``
   * - rob ``c_write_and_free``
     - a write and a free in one cycle
     - every top-level module but ``regs``, unit ``rob``
   * - alloc_ctrl ``queue_full_cover``
     - 16 queue entries are held
     - ``counters``, ``regs``, unit ``alloc_ctrl``
   * - alloc_ctrl ``err_baddesc_cover``
     - a push is refused with fewer than 16 entries held
     - ``counters``, ``regs``, ``reset``, unit ``alloc_ctrl``
   * - alloc_ctrl ``err_qfull_cover``
     - a push is refused with 16 entries held
     - ``regs``, ``counters``, unit ``alloc_ctrl``
   * - alloc_ctrl ``err_misorder_cover``, ``err_short_cover``,
       ``err_notlast_cover``
     - ingest reports each stream error
     - ``counters`` for all three, ``review`` for MISORDER and SHORT,
       ``regs`` and ``reset`` for MISORDER, unit ``alloc_ctrl``
   * - alloc_ctrl ``err_nlim_cover``
     - an RE leaves with NLIM
     - unit ``alloc_ctrl`` only, because no top-level test runs an RE to 2^18 - 1 nodes
   * - alloc_ctrl ``err_poolwr_cover``
     - a write of POOL_MAX is refused
     - ``counters``, ``regs``, ``review``, unit ``alloc_ctrl``
   * - alloc_ctrl ``err_set_and_clear_cover``
     - a W1C of a stream error bit meets the same error
     - ``regs``, unit ``alloc_ctrl``
   * - alloc_ctrl ``push_and_done_cover``
     - a push and an allocation completion in one cycle
     - ``budget``, unit ``alloc_ctrl``
   * - ingest ``erased_group_end_cover``
     - an RE of a group without its columns is erased
     - ``counters``, ``review``, unit ``ingest``
   * - ingest ``held_beat_cover``
     - a beat is held while the source offers the next
     - ``counters``, ``review``, unit ``ingest``
   * - ingest ``short_symbol_cover``, ``missing_tlast_cover``
     - SHORT and NOTLAST are reported
     - ``counters`` for both, ``review`` for SHORT, unit ``ingest``
   * - ingest ``skip_cover``, ``skip_again_cover``
     - a flagged beat skips a pending descriptor, and does so again while
       a beat is held
     - ``counters``, unit ``ingest``
   * - ingest ``pending_full_cover``
     - 32 REs wait between ingest and dispatch
     - every top-level module, unit ``ingest``
   * - ingest ``group_wait_cover``
     - a group's first received vector is held only because a group waits
       for QR
     - unit ``ingest`` (the top-level modules were not measured)
   * - ingest ``stalled_take_cover``
     - received vectors are taken in two stalled cycles two apart
     - unit ``ingest`` (the top-level modules were not measured)
   * - ingest ``budget_hold_release_cover``
     - a budgeted received vector is taken in the first cycle that the
       hold allows
     - unit ``ingest`` (the top-level modules were not measured)
   * - alloc_ctrl ``budget_hold_cover``
     - the budget hold falls
     - unit ``alloc_ctrl`` (the top-level modules were not measured)
   * - rotate ``queue_full_cover``
     - the W FIFO holds four groups
     - ``budget``, ``modes``, ``reset``, ``review``, ``targets``, unit
       ``rotate``
   * - rotate ``out_stall_cover``
     - the dispatcher stalls rotation's output
     - every top-level module, unit ``rotate``
   * - rotate ``erased_bypass_cover``
     - an erased RE passes while no group is waiting
     - ``counters``, ``review``, unit ``rotate``
   * - rstore ``all_held_cover``
     - all 16 entries are held
     - unit ``rstore``
   * - rstore ``write_blocked_cover``
     - QR offers an entry that is still held
     - unit ``rstore``
   * - rstore ``write_and_release_cover``
     - a write and a release in one cycle
     - ``counters``, ``flow``, ``modes``, ``review``, ``targets``, unit
       ``rstore``
   * - engine ``column_skip_cover``, ``row_skip_cover``,
       ``pending_skip_cover``, ``failed_leaf_cover``,
       ``finish_by_cut_cover``, ``distance_tie_cover``
     - the engine's own search events, on internal state
     - as in the table of the engine's cover properties above, unit
       ``engine``
   * - engine ``first_leaf_arms_cover``, ``new_ml_sets_cover``,
       ``counter_babai_sets_cover``, ``tie_leaf_stays_armed_cover``
     - each radius update of the leaf processor, on internal state
     - as in the table of the engine's cover properties above, unit
       ``engine``
   * - engine tail ``tail_switch_cover``, ``tail_switch_first_leaf_cover``,
       ``tail_switch_topup_asked_cover``, ``tail_failed_node_cover``
     - the switch to the tail, on internal state
     - every top-level module for the first and the last, ``budget`` for
       the switch after the first leaf, ``budget``, ``mixed``, ``modes``,
       ``reset``, ``review`` and ``targets`` for the switch while a request
       waits, unit ``engine``
   * - qr ``zero_diagonal_cover``
     - a zero diagonal in QR, on internal state
     - ``mixed``, ``review``, unit ``qr``

The cover points of the engine and QR sit in their own checkers, and so do
the two of the dispatcher on the checker's pool step, which replaced points
of the same meaning on the ports. The column is from a run of
``make coverage`` on the RTL before soft input, which hit every point. The
rows marked "the top-level modules were not measured" were added after
that run, and give only the unit testbench that hits them. The ``make
coverage`` of the CI run on the final RTL hit every one of the 55 cover
points of the checkers, these rows among them.

Readings of the specification
-----------------------------

Where the specification leaves a choice, the tests take the reading
below.

* Allocation tags are handed out in push order, modulo 16, from 0 after
  reset.
* A beat whose kind or symbol index differs from the expected one is
  dropped with the beats after it until the column-0 beat of a later
  symbol of the same allocation or a flagged beat. REs not received by
  then are erased, and REs already received keep the data they got,
  even when a lost beat shifted it.
* A flagged beat inside an allocation ends it, with the rest erased.
* The descriptors of a test are all pending before its first flagged
  beat, so a flagged beat may skip any of them.
* A beat dropped before the first flagged beat after reset sets
  MISORDER.
* Bits of a register that the map does not name read as 0, and so does
  PUSH.
* An unaligned address is an undefined address.
* A write to a read-only register is ignored without ``pslverr``.
* An access that is already under way when the block leaves reset
  completes at the same edge as one presented in the first cycle after
  ``rst_n`` rises.
* ``irq`` follows ERR in the same cycle.
* The turns left before the finish-by time, which limit a top-up, are
  counted as for the trim at dispatch, and neither count is exact. A cut
  RE may therefore leave a few nodes of its grant unused, and a top-up
  may leave no more than a trim does.
* An offer that is the oldest valid offer in cycle t is granted by cycle
  t + 2 when it is still the oldest in cycle t + 1. When another offer is
  granted in cycle t and an older offer is raised in cycle t + 1, the second
  rule of the completion order gives the grant of cycle t + 2 to the offer
  raised in cycle t + 1, and the first one waits for the grant after it.

* Sequence numbers of the a priori window start at the first RE pushed
  after reset, so with nothing else pushed the oldest unreleased RE of
  the first soft allocation has the number 0.
* A ZAPR RE has no last a priori beat of its own, so the beat with the
  early ``tlast`` or the wrong index counts as its last a priori beat,
  and the flagged beat that skips or closes an allocation counts as the
  last a priori beat of the REs it erases. Each is timed when it is
  taken, which can be later than when it was matched, so the latency
  bound of the REs behind them is never tighter than the
  specification's.
* The hard bits of a hard RE are its ML bits, as for a soft RE, and
  appear in HARD of every status beat.
* A received vector that ingest took for an RE later erased on the a
  priori stream still counts as the first received vector of its group
  for the minimum-residual order. The tests that erase REs on the a
  priori stream use natural order, so they do not depend on this.

* Hard REs see no change from the look-ahead unit when a hard RE's LLRs,
  status beat and the cycles of its LLR bytes do not depend on the a
  priori bytes of the soft allocations around it, with every input beat
  taken in the same cycle. A soft RE still takes an engine context, a
  reorder slot and a place in rotation, and its cap is broadcast to the
  REs ahead, so the hard REs are compared with the same soft allocations
  carrying other a priori bytes, not with a run without them. The soft
  allocations of that test end at their first leaf, so their own timing
  cannot depend on their a priori bytes.
* A group has left QR 111 cycles after its pilot beat while QR's outputs
  are ready (architecture note, Rate and latency budget). No port shows
  it, so an a priori beat taken later than that counts as arriving after
  the group left QR.

* QR writes a record's channel part and its order in either order, and
  orders of different records out of record order, so a natural group's
  order comes before the order of a minimum-residual group ahead of it.
* ``la_qr_free`` is low in reset and in the first cycle after ``rst_n``
  rises, and high from the second.
* The look-ahead unit testbench does not check the levels at or above L of
  a searched RE's path, because rotation never reads them.

Not covered
-----------

* A tail with one layer. With L = 1 the tree is exhausted after the
  first leaf, so the rank-1 allocations of ``test_budget_modes`` check
  only that TAIL stays 0 and that GRANT stays at AVG.

* A counter wrap. The smallest, ERR_COUNT, wraps after 2^32 events,
  which no simulation reaches, and the testbench does not force internal
  state. The read rule for a wrap is the one that
  ``test_count_read_meets_event`` checks for an increment.
* Two NLIM events in one cycle. An unlimited RE takes about 2^18 nodes to
  reach the limit, which is too long for the top-level tests.
