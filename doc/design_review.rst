Design review
=============

The plan was reviewed twice before design work, each time by reviewers who
had only the requirements and the plan. They worked concrete cases through it
and reported the faults they could show. Each fault below held for the plan,
was fixed in the plan or in the specification, and is covered by the named
test or run. Tests named ``test_review.*`` live in ``dv/top/test_review.py``.

First review
------------

+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| id   | failing case                                               | severity | fix                                                        | covered by                 |
+======+============================================================+==========+============================================================+============================+
| DR1  | At 30 dB each RE used about 20 of g = min(512, P + 64) and | high     | The ceiling covers P and the lent part of live grants,     | ``test_review.dr1``        |
|      | returned the rest, so about 40 live grants held some       |          | P + B <= POOL_MAX.                                         |                            |
|      | 21,000 nodes that a following 10 dB allocation spent.      |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR2  | A hard RE at the head with g = 512 let easy REs fill all   | high     | Every budgeted RE has a finish-by time; the grant is       | ``test_review.dr2``        |
|      | 512 slots; RE 512 then left about 2,340 cycles after its   |          | trimmed to it and the engine ends the RE there.            |                            |
|      | last beat against 2,248.                                   |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR3  | The latency bound was weakened to the largest cap ahead; a | high     | Each allocation's cap is broadcast to the REs ahead,       | ``test_review.dr3``        |
|      | cap-8 allocation behind a cap-512 RE waited about 2,100    |          | which take the smaller cap for their finish-by time.       |                            |
|      | cycles.                                                    |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR4  | The fixed clip radius left out the group exponent, so a    | medium   | Rotation folds the exponent into the radius (RCLIP).       | ``test_review.dr4``        |
|      | channel scaled by 4 got a radius 4 times too small.        |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR5  | Seeding the engine with the Babai point broke the anchor   | medium   | Rotation performs the first descent and the first leaf is  | not built yet (adaptive    |
|      | of adaptive radius.                                        |          | the first Babai point.                                     | radius)                    |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR6  | An erased group never freed its R store entry, so after 16 | high     | An entry is freed when the group's last RE passes the      | ``unit-rotate`` R store    |
|      | errors QR stalled for good.                                |          | dispatcher, searched or erased.                            | checker, erasure path not  |
|      |                                                            |          |                                                            | built yet                  |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR7  | One wrong ``tlast`` shifted every later symbol, and after  | high     | ``tuser`` carries the symbol index and a first-beat flag;  | ``test_reset``             |
|      | reset a new descriptor met the rest of an old allocation.  |          | after reset beats are dropped up to a flagged beat.        |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR8  | A near-tie LLR rounded to 0 lost the hard decision.        | high     | A nonzero difference that rounds to 0 leaves as one step   | ``test_review.dr8``        |
|      |                                                            |          | with the ML sign.                                          |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR9  | At A = C = 128 and 10 dB, REs waited about 258 cycles for  | medium   | The finish-by time trims or cuts such REs.                 | ``test_review.dr9``        |
|      | a context and left after about 802 cycles against 712.     |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR10 | Global settings changed under traffic acted on REs in      | medium   | LLR fraction bits and status enable are descriptor fields; | ``test_review.dr10``       |
|      | flight.                                                    |          | POOL_MAX is written only while idle.                       |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR11 | The throughput figure measured from the first LLR beat     | high     | The figure is the sustained rate between the first input   | ``make measure``           |
|      | could improve as the design slowed.                        |          | beats of the second and fourth of four copies.             |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR12 | The engine loop as first split needed about 14.6 ns        | high     | Next candidate off the loop, threshold slice, parallel     | engine synthesis,          |
|      | against 10 ns.                                             |          | pruning compares, odd multiples at load.                   | README                     |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| DR13 | With admission every 2 cycles, one hard RE let 512 easy    | high     | Admission is paced by output bytes, and the finish-by time | ``test_review.dr13``       |
|      | REs fill the buffer, and a later RE left about 3,150       |          | bounds every RE that waited for a slot.                    |                            |
|      | cycles after its last beat.                                |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+

Second review
-------------

+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| id   | failing case                                               | severity | fix                                                        | covered by                 |
+======+============================================================+==========+============================================================+============================+
| SR1  | Greedy borrowing at dispatch: with A = 64, C = 512 and a   | medium   | Still open; listed in the README known issues.             | ``test_review.sr1``        |
|      | full pool the first REs take the pool whether they need it |          |                                                            |                            |
|      | or not, and most hard REs that follow get only 64 nodes.   |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| SR2  | One lost or surplus beat paired every later allocation     | high     | The flagged first beat carries the allocation number,      | ``test_reset``             |
|      | with the wrong descriptor.                                 |          | which must match the descriptor's.                         |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| SR3  | A long sink stall used up the search time of the REs       | medium   | The time base stops while an output is stalled.            | ``test_review.sr3``        |
|      | waiting before dispatch.                                   |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| SR4  | A zero-diagonal layer still carries information through    | medium   | Only the row is zeroed; the layer is searched and its      | ``test_mixed``             |
|      | the rows above, but its LLRs were forced to zero.          |          | LLRs are computed.                                         |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| SR5  | A lower cap broadcast at its first RE came too late for    | high     | The cap is broadcast when the allocation starts, and an RE | ``test_review.sr5``        |
|      | the REs ahead to drain within its latency.                 |          | is admitted only while the bytes ahead fit 64 x its cap.   |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
| SR6  | Dense packing held an RE's last bytes until the next       | medium   | A partial beat leaves after 16 idle cycles.                | ``test_flow``              |
|      | symbol, about 13,700 cycles later.                         |          |                                                            |                            |
+------+------------------------------------------------------------+----------+------------------------------------------------------------+----------------------------+
