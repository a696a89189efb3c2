Design review
=============

The plan was reviewed twice before design work, each time by reviewers who
had only the requirements and the plan. They worked concrete cases through it
and reported the faults they could show. Later changes of the architecture
were reviewed the same way, each in a section of its own. Each fault below
was fixed in the plan or in the specification, is listed as open, or went
with a change that was withdrawn. The
tests named here are in ``dv/top/test_review.py`` unless another module is
given.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - At 30 dB each RE used about 20 of g = min(512, P + 64) and returned
       the rest, so about 40 live grants held some 21,000 nodes that a
       following 10 dB allocation spent.
     - high
     - The ceiling covers P and the lent part of live grants,
       P + B <= POOL_MAX.
     - ``test_dr1_pool_ceiling``, pool checker
   * - DR2
     - A hard RE at the head with g = 512 let easy REs fill all 512 slots,
       and RE 512 left about 2,340 cycles after its last beat against 2,248.
     - high
     - Every budgeted RE has a finish-by time. The grant is trimmed to it and
       the engine ends the RE there.
     - ``test_dr2_slot_wait``
   * - DR3
     - The latency bound was weakened to the largest cap ahead, and a cap-8
       allocation behind a cap-512 RE waited about 2,100 cycles.
     - high
     - Each allocation's cap is broadcast to the REs ahead, which take the
       smaller cap for their finish-by time.
     - ``test_dr3_cap_broadcast``
   * - DR4
     - The fixed clip radius left out the group exponent, so a channel
       scaled by 4 got a radius 4 times too small.
     - medium
     - Rotation folds the exponent into the radius (RCLIP).
     - ``test_dr4_clip_radius_exponent``
   * - DR5
     - Seeding the engine with the Babai point broke the anchor of adaptive
       radius.
     - medium
     - Rotation performs the first descent, so the first leaf is the first
       Babai point.
     - ``test_dr5_first_leaf_anchor``
   * - DR6
     - An erased group never freed its R store entry, so after 16 errors QR
       stalled for good.
     - high
     - An entry is freed when the group's last RE passes the dispatcher,
       searched or erased.
     - ``test_dr6_erased_groups_free_entries``, R store checker
   * - DR7
     - One wrong ``tlast`` shifted every later symbol, and after reset a new
       descriptor met the rest of an old allocation.
     - high
     - ``tuser`` carries the symbol index and a first-beat flag, and after
       reset beats are dropped up to a flagged beat.
     - ``test_reset.py``
   * - DR8
     - A near-tie LLR rounded to 0 lost the hard decision.
     - high
     - A nonzero difference that rounds to 0 leaves as one step with the ML
       sign.
     - ``test_dr8_near_tie``
   * - DR9
     - At A = C = 128 and 10 dB, REs waited about 258 cycles for a context
       and left after about 802 cycles against 712.
     - medium
     - The finish-by time trims or cuts such REs.
     - ``test_dr9_budget_above_supply``
   * - DR10
     - Global settings changed under traffic acted on REs in flight.
     - medium
     - LLR fraction bits and status enable are descriptor fields, and
       POOL_MAX is written only while idle.
     - ``test_dr10_settings_per_descriptor``
   * - DR11
     - The throughput figure measured from the first LLR beat could improve
       as the design slowed.
     - high
     - The figure is the sustained rate between the first input beats of the
       second and fourth of four copies.
     - ``test_measure.py``, ``test_targets.py``
   * - DR12
     - The engine loop as first split needed about 14.6 ns against 10 ns.
     - high
     - Next candidate off the loop, threshold slice, parallel pruning
       compares, odd multiples at load.
     - engine synthesis (README)
   * - DR13
     - With admission every 2 cycles, one hard RE let 512 easy REs fill the
       buffer, and a later RE left about 3,150 cycles after its last beat.
     - high
     - Admission is paced by output bytes, and the finish-by time bounds
       every RE that waited for a slot.
     - ``test_dr13_fast_admission``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR1
     - Borrowing at dispatch is greedy. With A = 64, C = 512 and a full pool
       the first REs take the pool whether they need it or not, and most hard
       REs that follow get only 64 nodes.
     - medium
     - An RE is dispatched with its own average budget. A context that has
       nearly spent its grant draws top-ups of up to 32 nodes, one per cycle
       over all engines, so the pool goes to the REs that run short.
     - ``test_pool_borrowing_hard_res``, formal pool proof
   * - SR2
     - One lost or surplus beat paired every later allocation with the wrong
       descriptor.
     - high
     - The flagged first beat carries the allocation number, which must
       match the descriptor's. A broken allocation ends with erased REs, and
       a flagged beat that matches a later descriptor skips the ones ahead.
     - ``test_lost_and_surplus_beat``, ingest unit tests
   * - SR3
     - A long sink stall used up the search time of the REs waiting before
       dispatch.
     - medium
     - The time base stops while an output is stalled.
     - ``test_long_stall_then_search``
   * - SR4
     - A zero-diagonal layer still carries information through the rows
       above, but its LLRs were forced to zero.
     - medium
     - Only the row is zeroed, the layer is searched, and its LLRs are
       computed.
     - ``test_zero_diag_nonzero_llrs``
   * - SR5
     - A lower cap broadcast at its first RE came too late for the REs ahead
       to drain within its latency.
     - high
     - The cap is broadcast when the allocation starts, and an RE is admitted
       only while the LLR bytes ahead fit within 64 x its cap.
     - ``test_lower_cap_after_cap512``
   * - SR6
     - Dense packing held an RE's last bytes until the next symbol, about
       13,700 cycles later.
     - medium
     - A partial beat leaves after 16 cycles without a next RE, counted
       from its first byte since FD5.
     - ``test_partial_beat_inside_allocation``

Review of the tail rule
-----------------------

The tail rule (detection algorithm note, section on the tail), with the TAIL
status bit and TAIL_COUNT, is a later change of the architecture and got the
same review. It was read against the requirements and the sections of the
algorithm note and the interface specification that it depends on. The
cases were worked through the specification by hand, and no model or
simulation was run, so the accuracy aim of the change is not checked here.
The fixes below have been made in the specification, the model and the RTL,
and each is covered by the tests named in the table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TR1
     - With A = L = 4 and C = 512 the context asks for a top-up from
       dispatch (one node left), and its first turn makes n = g = 4. The
       pool rules do not say which grant that turn is compared with when the
       request is served while the turn is in flight or in the cycle the RE
       completes. In the stated order (completion, dispatch, top-up) the
       completion returns a lent part of 0, and then d = 32 nodes move from
       P to B for an RE that has ended, while the status beat can show
       NODES 4, GRANT 36 and EXH. Nothing returns them, so at
       POOL_MAX = 1,024 thirty-two such cycles leave P = 0 for good and no
       RE enters its tail again. The same race at n = A decides whether an
       RE counts node A + 1 and sets TAIL.
     - high
     - Specified as proposed. A turn ends the search when n reaches the
       grant held at its start. A context stops asking in the cycle of its
       completion, so the dispatcher serves no request of it from then on,
       and the completion returns the lent part of the grant that the
       dispatcher holds, top-ups of the last turn included. GRANT shows the
       grant of the last turn, so EXH always comes with NODES = GRANT. The
       interface lists both cases among the requests that meet, and the
       model's pool and schedule apply them.
     - Model: ``test_pool_topup_at_completion``,
       ``test_schedule_lends_only_to_live_contexts`` (B checked against the
       lent parts of live contexts every cycle). Top level:
       ``test_topup_at_completion`` in ``dv/top/test_budget.py``. Unit:
       ``a_lent_sum`` in the dispatcher's checker, B equal to the lent
       parts of the REs loaded and not yet credited
   * - TR2
     - In the tail a level-0 node is counted and its distance formed, but
       the leaf update runs only when d < D. With D = 1,000, a tail descent
       through PED_1 = 990 reaches a leaf with d = 1,000 that differs from
       m in bit b, where lam[b] = DMAX. The leaf fails, and the exact tie
       leaves as the clip level (127 at the default CLIP) with the ML sign
       instead of 0. With d = 1,200 and lam[b] = 5,000 the LLR is formed from a difference of
       4,000 metric units instead of 200. A counter distance that a tail
       leaf reaches is therefore not lowered as the section states.
     - medium
     - Specified as proposed. D replaces ``lam'`` only in the selections
       and the tests of levels 1 and up, and the leaves keep the usual test
       and update. The sentence that a passing tail leaf is always a new ML
       point is dropped. The model's search and its tail tests follow.
     - Model: ``test_tail_leaf_updates_keep_the_node_order`` (node order,
       node count, ending and ML point the same with and without the
       level-0 updates, random REs under every radius code),
       ``test_tail_tie_llr`` (the tie of the failing case gives 0).
       Top level: ``test_tail_tie_on_llr_stream`` in
       ``dv/top/test_budget.py``
   * - TR3
     - Top-ups go to REs that cannot use them. With L = 1 and A <= 8 every
       RE asks at dispatch, although its tree ends after one turn. A 4-layer
       RE with A = 64 whose finish-by time, as dispatched or after a cap
       broadcast, leaves room for 4 nodes past A asks at n = 56, takes 32
       and is cut at n = 68, so 28 nodes sit unused in B for about 48
       cycles. With P = 32 at that serve, a tail RE that asks one cycle
       later waits at P = 0 and, unless another completion refills P within
       its last 8 turns, ends with EXH and TAIL.
     - low
     - Both parts specified. A context asks only when L >= 2 and its grant
       is below ``n + r``, with r the whole turns that it can still take
       before its finish-by time, counted as for the trim at dispatch, and
       d is limited to ``n + r - g``. The context holds every input of
       this rule.
     - Model: ``test_pool_directed``, ``test_pool_topup_room``,
       ``test_schedule_lends_only_to_live_contexts`` (no cut once the
       finish-by time trims grants). Top level:
       ``test_topup_near_finish_by`` in ``dv/top/test_budget.py``
   * - TR4
     - An allocation with STAT_EN = 0 sends no status beat. TAIL_COUNT is
       defined as the REs sent with TAIL, so ten REs of such an allocation
       that counted a node past AVG can add 10 or 0.
     - low
     - Specified as proposed. TAIL_COUNT, EXH_COUNT, CAP_COUNT and
       CUT_COUNT are each defined by the status bit that the RE would
       carry, and count every RE with or without status.
     - Top level: ``test_tail_count_without_status`` in
       ``dv/top/test_budget.py``

Review of the completion order
------------------------------

Handing finished REs to the LLR unit oldest first (architecture note,
Completion order) changes a rule between the engines and the LLR unit, so it
got the same review. The reviewer read the requirements and the
specification, worked the cases by hand and ran no simulation. Four faults
were found, and the fixes below are in the specification and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CO1
     - The time base stops while an output is stalled, so every RE accepted
       during a stall got one time stamp and one finish-by time. With the
       LLR sink held for 400 cycles, a 3-layer, 16-QAM, cap-512 allocation
       at 0 dB filled the 64 contexts and put 31 more REs before dispatch,
       all stamped alike. After the stall they were trimmed, ended together
       and reached the LLR unit in one burst, so the last left about 85
       cycles after its finish-by time, or 101 with a partial last beat,
       against 72.
     - high
     - A stalled cycle counts when it or the cycle before takes a received
       vector, and ingest takes at most one received vector every second
       cycle during a stall. REs accepted in a stall are stamped at least
       two counts apart, the LLR unit's rate. The finish-by margin K
       becomes 120, which leaves 80 cycles behind the engine, because the
       densest burst without a stall (31 rank-2 REs that arrive in 34
       cycles) used 70 of the 72 cycles that K = 128 left.
     - ``test_latency_stall_stamps``, ``test_latency_densest_burst`` and
       ``test_latency_cut_burst_sink_stall`` in ``dv/top/test_latency.py``;
       ingest unit tests ``stall_spaces_time_stamps``,
       ``stall_alternating`` and ``random_stall_and_hold``
   * - CO2
     - The third arbiter rule read "an offer that is the oldest valid offer
       in cycle t is granted by t + 2". An older record written in t and
       offered in t + 1 is granted first, so the rule fired on legal
       traffic.
     - medium
     - The rule holds for an offer that is the oldest in cycles t and t + 1.
     - arbiter checker and formal task ``arb`` (verification note), LLR unit
       tests ``oldest_first_order`` and ``oldest_first_random``
   * - CO3
     - A budgeted RE behind an unlimited one had no latency bound. A cap-4
       RE admitted right after an unlimited 4-layer, 256-QAM allocation at
       0 dB waits for up to 2^18 - 1 nodes, about a million cycles, against
       216.
     - medium
     - A budgeted RE is not admitted while an unlimited allocation that
       ingest has started is still held, so its latency starts when the
       unlimited allocation has left.
     - ``test_budgeted_behind_unlimited`` in ``dv/top/test_mixed.py``;
       ingest unit test ``budget_hold_admission``, allocation control unit
       test ``budget_hold``
   * - CO4
     - The budget behind the engine gave the path only as "about 25
       cycles", with no bound on the wait in the arbiter, so the margin
       could not be checked. The interface's "oldest first, by arrival"
       was loose where time stamps tied.
     - low
     - The architecture note gives a maximum for each step and the
       arbiter's wait (Rate and latency budget), and the interface says
       "by sequence number".
     - every directed test of ``dv/top/test_latency.py`` and the soak test
       on three seeds

The cases that the reviewer worked without finding a fault each have a
directed test: 64 contexts cut by one broadcast at rank 1, QPSK and group
12 (``test_latency_cut_burst_rank1``), cut REs queued when the sink stalls
(``test_latency_cut_burst_sink_stall``), an erased group behind a cut burst
(``test_latency_erasures_among_cuts``), cap 4 right behind cap 512 at 30 dB
(``test_latency_cap4_behind_cap512``), a reset with completions pending
(``test_latency_reset_with_completions_pending``), the age compare across
the wrap of the sequence number (LLR unit test ``oldest_first_order``) and
one engine granted in two grants running (engine unit tests).

The reviewer also noted that while the time base is stopped a context's
reach grows by one every turn, so a top-up served during a stall can run
past the reach after it, and the RE then ends cut with lent nodes unused.
This is the waste that TR3 removed, limited to stalls, and it is listed in
the README.

Review of soft input
--------------------

Soft input (detection algorithm note, Soft input;
interface note, A priori stream) adds a second input stream, a priori costs
in the metric and an extrinsic output. The plan's own review found the
faults SI1 to SI5 before the specification was written, and their fixes are
part of it. The rules that the specification added beyond the plan were
then reviewed by one reviewer who had only the requirements, the plan and
the specification. The look-ahead arithmetic was not part of that review.
The top-level tests named below are in ``dv/top/test_soft.py`` and
``dv/top/test_soft_review.py``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SI1
     - Extrinsic LLRs taken from a clipped ``L_D``: with F = 3, CLIP = 127,
       ``L_A = +127`` and +40 from the channel, ``L_E`` was 0 instead of
       +40, and with CLIP = 64, ``L_A = +80`` and +30, it was -16.
     - high
     - ``L_D`` is formed unclipped and the clip acts on ``L_E``. Counter
       distances are clipped to ``D + RCLIP + a_b`` or
       ``D + max(0, RCLIP - a_b)`` and the spheres move the same way.
     - ``test_extrinsic_clip``; LLR unit and model tests of the two cases
   * - SI2
     - The a priori stream could not resynchronize. A skipped allocation
       on the input stream paired later a priori bytes with the wrong
       allocation and hung, and a reset shifted every later allocation's
       a priori by one.
     - high
     - ``s_axis_apr_tuser`` carries the first-beat flag and allocation
       number, the input stream's match, skip and drop rules apply, and a
       skipped allocation leaves erased.
     - ``test_skip_on_input_stream``, ``test_skip_on_apr_stream``,
       ``test_reset_apr_traffic``
   * - SI3
     - A late a priori beat cut the hard REs queued behind it, which left
       about 1,080 cycles after their last beat against 456.
     - high
     - Ingest's time base stops while its oldest RE waits for a priori
       bytes alone, and the bound counts from the later beats.
     - ``test_decoder_stall``
   * - SI4
     - An erased soft RE left minus the a priori bytes of RE n - 512.
     - medium
     - The dispatcher writes zeros into the a priori RAM for an erased RE,
       and an erased RE leaves zeros.
     - ``test_erased_soft_re``
   * - SI5
     - The 64-bit status beat had no room for the zero-a-priori flag, and
       no port showed the hard decision in extrinsic mode.
     - low
     - The status beat has 128 bits with HARD and ZAPR, and the sign rule
       is checked on ``L_D`` and on HARD.
     - ``test_sign_rules``
   * - SF1
     - A skip or close on the a priori stream waited for the window, which
       waited for the skip. The decoder loses soft allocation S of 144 REs
       and sends the flagged beat of the next one, whose RE 144 lies
       outside ``R + 64`` with R = 0, and both streams stop for good.
     - high
     - A flagged beat is matched as soon as it is presented, so the skip or
       close and its erasures take effect while the beat still waits for
       the window.
     - ``test_apr_skip_behind_window``, ``test_apr_close_behind_window``,
       ``test_apr_skip_on_both_streams``
   * - SF2
     - Stopping the block's time base for an a priori wait lifted the
       finish-by times of REs already released. A hard allocation with
       A = C = 128 at 10 dB ahead of a soft one whose a priori bytes come
       3,000 cycles late left about 800 cycles after its last beats, against
       712.
     - high
     - Ingest stamps REs on a time base of its own, which also stops for
       the a priori wait, and moves each stamp onto the block's time base
       at release by the cycles in which only its own base stopped.
     - ``test_released_res_keep_finish_by``
   * - SF3
     - Up to eight REs completed by one a priori beat shared one time
       stamp. With 31 rank-1 QPSK REs waiting, four beats in four cycles
       stamped them T, T, T + 1 and T + 2, and the last one needed 102
       cycles behind the engine against 80.
     - high
     - Every RE is stamped at its received vector on ingest's time base,
       whose stop already covers the wait, so stamps stay two counts apart.
     - ``test_one_apr_beat_completes_many_res``
   * - SF4
     - Zero-diagonal layers of a soft RE were to leave zeros, against the
       hard rule that detects them through the other rows.
     - medium
     - They follow the normal rules in both output modes.
     - ``test_zero_diagonal_soft``
   * - SF5
     - A lost or repeated a priori beat shifted the bytes of the rest of
       the allocation onto the wrong bits with no flag.
     - medium
     - Every beat after the first carries its index modulo 256. A wrong
       index ends the allocation on the a priori stream, and the REs not
       complete run with zero a priori and ZAPR.
     - ``test_apr_lost_and_repeated_beat``, ``test_apr_index_wrap``,
       ``test_apr_lost_run_of_beats``
   * - SF6
     - The symbol cost was given as 26 bits. At 256-QAM with every byte at
       127 and a large noise variance each bit costs 2^24 - 1, and the sum
       of eight wraps.
     - medium
     - The symbol cost has 27 bits.
     - ``test_symbol_cost_width``
   * - SF7
     - A soft descriptor stopped being pending on the a priori stream once
       its allocation started, so ``s_axis_apr_tready`` fell after its
       first beat when it was alone in the queue.
     - low
     - It stays pending until its last beat is taken or it is closed,
       skipped or ended early.
     - ``test_single_soft_allocation``
   * - SF8
     - A lost flagged a priori beat made the beats behind it drop with no
       error event, so allocations behind it, hard ones included, waited
       with no ERR bit or interrupt.
     - low
     - Each dropped beat is an AMISORDER event, and the interface note
       says that the allocations behind wait in order.
     - ``test_apr_lost_flag``

The reviewer also asked for the width of the sequence numbers in the window
compare (now 2^20), for R to be taken at the start of the cycle, for an
RE erased on the input stream to stay erased under an early ``tlast``, for
the events of one flagged a priori beat to be reported one a cycle, for
the rule on a write of CTRL to cover both streams and for ``L_A`` to be
rounded half away from zero when F < FA. The specification now says each
of these. It found no fault in the bounds of the selection, which are true
lower bounds, in the extrinsic clip or in the saturation of ``L_D``.

Review of the full-metric descent, admission at QR's rate and the egress hold
-----------------------------------------------------------------------------

A first descent that chose every level of a soft RE on the full metric was
built as a second attempt at the soft budgeted-accuracy target, and it took
rotation from 16 to 20 cycles for every RE. One reviewer with only the
requirements and the specification worked the change by hand and with small
scripts against the model. The directed tests that its first finding asked
for showed that bursts of small REs could queue in front of QR, so ingest
now admits the first RE of a group only after QR has taken the groups ahead
(interface note, Input stream). A second reviewer, with no part in either
change, was given that rule together with the rotation latency and a trim of
the grant at the load in the dispatcher. The rows below are the faults that
the two reviews and the directed tests they asked for showed. The trim cost the sustained rate, because every load waited
a cycle for its grant, and the full-metric descent pushed the sustained rate
with soft input past its target at group 12. Both were withdrawn, so the
dispatcher is as before and rotation takes 16 cycles with the slice descent
(study note, Full-metric descent). FD2 to FD4 were faults of the withdrawn
descent and went with it. The tests named below are in
``dv/top/test_latency.py`` unless another file is named.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - FD1
     - The latency path table assumed that every RE is loaded before its
       finish-by time F. At the smallest caps (C = A = L) an RE reaches
       dispatch 134 to 145 cycles after its beat, past F, and runs its
       set-up turns and first leaf after F. Bursts of 36 such REs at
       group 4 queued in front of QR, which takes one group every 16
       cycles, and left up to 231 cycles after their beat against 204
       (cap 1), 214 against 208 (cap 2) and 220 against 216 (soft cap 4).
     - high
     - Ingest admits a group's first RE only after QR has taken every
       group ahead, so a group leaves QR at most 111 cycles after its
       pilot. The architecture note gives the path of REs loaded after F.
     - ``test_latency_cap1_burst_group4``,
       ``test_latency_cap2_burst_group4``,
       ``test_latency_cap4_burst_group4_soft`` and the other smallest-cap
       cases of the architecture note (Rate and latency budget)
   * - FD2
     - Rotation's four more cycles moved every RE's dispatch four cycles
       closer to its finish-by time, so a hard RE whose grant the time
       trims could get one turn less than before (L = 2, A = C = 8,
       unloaded: grant 7 in place of 8), and hard allocations were no
       longer bit for bit as before soft input in that case.
     - medium
     - Withdrawn with the descent. Rotation takes 16 cycles for every RE.
     - ``rate_and_latency`` (``make unit-rotate``)
   * - FD3
     - With four more cycles in rotation the REs between ingest and
       dispatch used about 30.4 of the 32 places at group 4 and line
       rate, which left little room for REs that wait for a context.
     - low
     - Withdrawn with the descent.
     - ``test_reduced_throughput``, ``make measure HSD_FULL=1``
   * - FD4
     - The descent's tie rule on the exact full metric could pick another
       amplitude than the leaf rule on the floored ``A(t) + c(t)``
       (16-QAM, e = -943, r = 435, costs 3, 1, 0, 1: the descent picks -1,
       the leaf rule -3), and it needed 53-bit compares.
     - low
     - Withdrawn with the descent. Both choices had the same partial
       distance.
     - none in the block, which has no such descent
   * - FD5
     - Egress restarted its hold of a partial beat at every appended RE,
       so with rank-1 QPSK REs at cap 1 arriving 15 cycles apart the
       pilot's beat left 251 cycles after its beat at group 12 and 206 at
       group 4, against 204.
     - high
     - The hold counts from the beat's first byte and an append does not
       restart it (interface note, LLR stream).
     - ``test_latency_partial_hold``,
       ``test_latency_partial_hold_group4``,
       ``hold_counts_from_first_byte`` (``make unit-egress``)

Review of the look-ahead unit
-----------------------------

The look-ahead metric moved out of rotation into a unit of its own
(architecture note, Look-ahead), fed from QR's channel part and order and
from ingest's release of settled soft REs. The plan's own review of this
arrangement found LA1 to LA5 before the specification was written. One
reviewer with no part in the design was then given the requirements and
the specification alone, worked every rule that the look-ahead adds by hand
and with a small script of the arithmetic, and reported LR1 to LR7. The
reviewer found no case in which a latency or rate bound fails. The tests
named below are in ``dv/top/test_latency_soft.py`` and
``dv/top/test_soft_lookahead.py`` unless another file is named.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LA1
     - The minimum-residual order is fixed 85 cycles after the pilot beat.
       A chain of 32 cycles after it gave a soft RE at L = 4, cap 4,
       group 12 its path at pilot + 117 against pilot + 105, past its
       bound.
     - high
     - Only the chain follows the order (selection, rows, descent), in 22
       cycles. The intake runs before. An RE whose grant ends at its first
       leaf sets up level 0 alone. The timing budget per order mode is part
       of the specification.
     - the 27 smallest-cap cases ``test_soft_cap*``; engine unit test
       ``setup_skip``
   * - LA2
     - Releasing a soft RE to the look-ahead and to rotation together put
       the whole look-ahead after QR, about 41 cycles late, and about 10
       cycles per soft RE.
     - high
     - Ingest releases a settled soft RE to the look-ahead unit on its own
       port, independent of rotation, and paths wait in a FIFO.
     - ingest unit tests ``la_release_before_rotation``,
       ``la_hard_release_unchanged``; ``test_lookahead_line_rate_group4``
   * - LA3
     - Four records deadlocked QR at group 4 in minimum-residual order, or
       slowed it to 7.5 cycles per RE.
     - high
     - Eight records, and a wait for a free record holds QR's acceptance
       and never its pipeline.
     - ``test_lookahead_records_full``; QR unit test
       ``test_records_free_held_low``; look-ahead unit test
       ``records_full``; formal task ``lookahead``
   * - LA4
     - A group whose last REs were erased never closed its record, so
       later groups paired with the wrong channel or the block hung.
     - high
     - Every RE of a soft group with L >= 2 passes the unit in order, an
       erased one as a token, and the group's last RE frees the record.
     - ``test_lookahead_short_group``; look-ahead unit tests
       ``erased_last_closes``, ``groups_without_record``
   * - LA5
     - ``z 2^sh`` reaches 2^48 with every H part at 1 LSB, sh = 15 and
       full-scale y, past the study's widths, so the descent could pick the
       far end of the constellation.
     - low
     - The widths are set for it (``Z`` 38 bits in chain units) and
       nothing saturates.
     - model test ``test_full_scale_matched_filter``; look-ahead unit test
       ``full_scale_z``
   * - LR1
     - With every a priori LLR at zero a soft RE at L >= 2 starts from the
       look-ahead's MMSE decision-feedback path, not the slice, so the
       specification's "hard search node for node" did not hold; 4,203 of
       20,000 random REs at L = 2 took another first path.
     - medium
     - The rule holds at L = 1 only. At L >= 2 the unlimited ML point and
       LLRs still equal the hard search's.
     - model test ``test_zero_apriori_is_an_mmse_descent``
   * - LR2
     - The hand-over condition "received vector and a priori bytes in"
       never holds for an erased RE or one that runs with ZAPR, so such an
       RE would never reach the unit and rotation would wait for its path
       forever.
     - medium
     - Ingest hands over an RE once it is settled, which includes erased
       and ZAPR REs.
     - ingest unit test ``la_random_ready``; ``test_lookahead_short_group``
   * - LR3
     - Nothing said when a record's written flags clear or that the chain
       reads G before the record is reused, so a group could take the last
       owner's order, or a reused record could be rewritten under a chain
       that still read it.
     - medium
     - The flags clear at the free, and the intake and chain read the
       record only in the cycle they take an RE. The last RE frees the
       record as its bundle enters the chain.
     - look-ahead unit tests ``records_full``, ``late_min_residual_order``;
       formal task ``lookahead``
   * - LR4
     - Hard cap-1 REs at group 12 right behind a soft group in
       minimum-residual order wait with it for its path. At the at-most
       figures of the specification the last takes 203 cycles against 204,
       and no test ran the case.
     - medium
     - A directed test of the burst.
     - ``test_latency.test_latency_cap1_behind_soft_group``
   * - LR5
     - The densest completion case under the soft admission limit was a
       rank-1 burst, whose REs never wait for a path, and no test ran a
       burst of 39 REs.
     - low
     - Soft REs at L = 1 keep the hard limit of 32, and a directed test runs
       39 soft rank-2 REs.
     - ``test_latency.test_latency_densest_burst_soft``
   * - LR6
     - The interface still gave an admission limit of 32 for every RE and
       held a record until the group's a priori bytes were in.
     - low
     - Both corrected.
     - interface note, Input stream and A priori stream
   * - LR7
     - Three figures of the latency budget were off.
     - low
     - Corrected: a soft RE in minimum-residual order keeps 13 cycles at
       C = L = 2, the FIFO holds at most 40 paths, and the table's path
       times are those of the RTL.
     - architecture note, Rate and latency budget
