Architecture
============

Himalaya-SD is a soft-output depth-first sphere detector for four receive
antennas and one to four layers, QPSK to 256-QAM. It runs on one 384 MHz
clock and is sized for one full NR carrier, 3,276 subcarriers by 28 symbols
per millisecond, which is 91.728 million REs per second or 4.186 cycles per
RE. The work per RE is bounded by a node budget and a finish-by time, so rate
and latency never depend on the channel.

.. code-block:: text

                 APB                                                     irq
                  |                                                       ^
          +-------v--------+   descriptors, tags, counters, errors        |
          |  alloc control |----------------------------------------------+
          +-------+--------+
                  |
   s_axis    +----v---+  H columns   +------+  W, R, order  +----------+
   --------->| ingest |------------->|  QR  |-------------->| rotation |
             +-+--+---+              +-+--+-+               +-+--+-----+
               |  |        H, G, order |  | R         paths   ^ ^  | yh, first descent, scale
               |  |   +------------+   |  |                   | |  |
               |  +-->| look-ahead |<--+  |                   | |  |
               |      +-----+------+      |                   | |  |
               |            +-------------|-------------------|-+  |
               |  y, noise variance       |                   |    v
               +--------------------------|-------------------+
                                     +----v----+   R   +-----------------+
                                     | R store |------>|   dispatcher    |
                                     +---------+       |  + budget pool  |
                                                       +--------+--------+
                                                                | load bus, cap broadcast
                                                       +--------v--------+
                                                       | 16 engines x 4  |
                                                       | contexts, each  |
                                                       | with leaf proc. |
                                                       +--------+--------+
                                                                | completions
   m_axis_llr +--------+   +-----------+   +----------+   +------v------+
   <----------| egress |<--|  reorder  |<--| LLR unit |<--|   arbiter   |<-- erasures
   m_axis_stat|        |   | 512 slots |   +----------+   +-------------+
   <----------+--------+   +-----------+

Units are joined by valid/ready handshakes and carry packed records from
``hsd_pkg``. Every RE carries its own configuration, so allocations of
different rank and modulation are in flight together. The arithmetic is fixed
in the detection algorithm note and the ports in the interface note.

Units
-----

=========================== ================== ========= ==================================================
unit                        module             instances storage
=========================== ================== ========= ==================================================
Allocation control          ``hsd_alloc_ctrl`` 1         16 descriptors in flops
Ingest                      ``hsd_ingest``     1         64-RE staging RAM, column staging
QR and ordering             ``hsd_qr``         1         the order search's row and record delay lines in
                                                         1R1W register files, the rest in flops
Look-ahead                  ``hsd_lookahead``  1         eight group records in flops, 64 bundles in 1R1W
                                                         RAM, a 64-entry path FIFO
Rotation                    ``hsd_rotate``     1         W FIFO of four groups
R store                     ``hsd_rstore``     1         16 entries, 1R1W RAM
Dispatcher and budget pool  ``hsd_dispatch``   1         pool registers
Search engine               ``hsd_engine``     16        level lists and completion records in 1R1W
                                                         register files, the rest of four contexts in flops
Leaf processor              ``hsd_leaf``       16        inside each engine
LLR unit                    ``hsd_llr``        1         pipeline registers
Reorder buffer              ``hsd_rob``        1         2 x 256 x 256 and 2 x 256 x 128 single-port RAMs
A priori RAM                ``hsd_rob_apr``    1         2 x 256 x 256 single-port RAMs
Egress                      ``hsd_egress``     1         4-record FIFO, a partial beat, 16-RE leave queue
=========================== ================== ========= ==================================================

RAMs sit behind ``hsd_ram_sp`` and ``hsd_ram_1r1w``. Each wrapper carries a
behavioural model for simulation. With ``HSD_ASAP7_MACROS`` defined it maps
arrays over 4,096 bits onto the ASAP7 fake macros (``fakeram7_256x256``,
``fakeram_256x64`` and ``fakeregfile_64x64`` tiles). The reset synchronizer is
``hsd_reset_sync``, and checkers are separate modules in ``dv/chk`` bound to
each unit.

Data path
---------

We keep REs in order from ingest to egress. Ingest numbers every RE with a
sequence number, whose low nine bits are its reorder slot, and every group
with a running count, whose low four bits are its R store entry. QR works on
whole groups and hands R to the R store and W to rotation. Rotation pairs
each RE with its group's W in order, forms the rotated vector and walks the
first descent, so an engine's first turn is already the first leaf.

Inside QR, a value that is written once and read a fixed number of steps
later waits in a circular buffer in a 1R1W register file (``hsd_qr_delay``).
These are the rows of the order tree's roots and of its first two levels on
their way to the pilot residuals, and the records of each pair of orders
until their scores are known. The buffers are 174 to 832 bits wide and 16
to 64 entries deep, and take 25 ``fakeregfile_64x64`` tiles. The record
buffer uses 16 of the 64 entries of its 13 tiles, which costs about the area
of the flops it replaces. The Schur complements that a level of the
tree hands to the next are read 7 to 16 steps after they are formed, at two
or three delays each, so a buffer for each delay would cost more area than
the flops. They stay in flops, as do the results that wait in six slots for
the output.

The dispatcher reserves the RE's reorder slot, reads its R store entry one RE
ahead, sets the grant from the budget pool and loads the RE into a free
engine context over one load bus, round-robin over the engines. The last RE
of a group frees the group's R store entry whether it was searched or erased.

Each engine runs four contexts in strict rotation on a four-stage node
pipeline, so a context gets one turn every four cycles and a turn visits one
node. The rotation starts again at every reset of the engine. Counting the
first cycle with the engine's reset released as cycle 0, stage 1 holds
context c in the cycles whose number is c modulo 4. The slow parts stay out
of the loop: the first child of a level is a threshold slice, the pruning
test compares the pending node with every relevant counter distance in
parallel, and R times each odd amplitude is formed at load.

Every turn at a level above the leaves also runs that level's selection with
the thresholds as they stand. The level's distance lists in zigzag order
(``AZ``, ``BZ`` and the amplitude of each position) are written once, by the
turn that enters the level, into a register file of 16 entries, one per
context and level, and a turn reads its own level in stage 1. In stages 1
and 2 the bound unit forms ``base_k`` and the thresholds of the level's own
bits from the clipped counter distances, and the enumeration forms the
minimum of every column and row from the counts ``c_i``. Stage 3 tests each
minimum against ``base_k`` and its own threshold and runs two minimum
searches side by side, one over every valid minimum and one over those that
pass their own threshold. While some minimum lies below ``base_k`` the first
is the answer, so the base decides late, and stage 4 finishes the minimum
and its partial distance, where a failed pending node takes it at once.

The leaf processor forms the counter-symbol distances of the leaf level in
stage 2, updates D, the ML bits and the counter distances in stage 3 and the
radius state in stage 4. It keeps ``D + RCLIP`` and, for each sphere, the
bound ``D + rho`` rather than ``rho``, so the bound unit clips a counter
distance with compares alone. A new ML point lowers the bound of a sphere
that it does not set by the drop in D, which keeps that sphere's ``rho``.

A loaded hard RE spends ``L - 1`` set-up turns on the levels of the first
descent (level 1 is set up beside the first leaf), and one at L = 1. A soft
RE spends L, because level 1 is set up before its first leaf (Soft input,
below). Set-up turns count no nodes. The context spends one more turn to
move the finished RE into the completion register file. A finished RE leaves
from there to the LLR unit, and the context takes a new RE at its next turn.

An RE that ends at its first leaf needs only the lists of level 0, from
which the leaf processor takes the counter-symbols, so it sets up level 0
alone in one turn and skips the rest of its set-up. The context decides this
at the load from the load record: the grant is L, and L is below A or equal
to the cap. A top-up is asked only from a grant of at least A and below the
cap (Budget and time), so nothing can raise such a grant, and the first leaf
ends the search. A cap broadcast only moves the finish-by time earlier, and
the first leaf is never cut, so a broadcast cannot make the RE need a level
that it did not set up. An RE loaded with ``A = L`` below its cap keeps its
whole set-up, because a top-up can still reach it. The skip changes no node
and no result, only the turns before the first leaf.

The completion record carries the ML distance, the ML bits and the counter
distances. With an adaptive radius each counter distance below DMAX is
already clipped to ``D + rho`` of its sphere, and the LLR unit applies
``D + RCLIP`` for every radius mode but none, so it needs no sphere state.

The LLR unit takes finished REs from the 16 engines and the erasure path,
oldest first (Completion order), forms the LLRs, restores the original layer
order and NR bit order and writes the record into the RE's slot. Egress
reads slots in order, packs LLR bytes densely into beats, sends the status
beat, frees the slot and reports finished allocations.

The a priori bytes of a soft RE wait in the a priori RAM (``hsd_rob_apr``)
at the RE's reorder slot. The dispatcher writes the entry in the cycle after
it reserves the slot, with zeros for an erased RE, and the engines get the
costs and preferred bits alone. The LLR unit reads the entry of an extrinsic
RE while the RE's second half is three stages ahead of the record, and
takes the aligned a priori LLR off ``L_D`` in the record stage, so the unit
keeps its latency of 8 cycles. Like the reorder buffer, the RAM has two
single-port banks split by slot parity:

* A read that meets a write on its bank is retried in the next cycle, and
  the write goes ahead. Slots are reserved in order, at most one per cycle,
  so a write in the next cycle is on the other bank and the retried read is
  served.
* A slot's entry is written before its RE can be loaded into an engine, so
  long before the completion reads it, and it is written again only after
  egress has freed the slot. Erased REs are never read.

Completion order
----------------

Finished REs reach the LLR unit oldest first, because egress sends REs in
order and the oldest RE is the one that every later RE waits for. The age of
an RE is its sequence number. Ingest numbers REs in the order of their
received-vector beats, so the sequence number also orders arrival times,
and it orders the finish-by times of budgeted REs as well, because every
cap broadcast that reaches a younger RE reaches the older ones too. No two REs
share a time stamp, because the time base counts every cycle that takes a
received vector (Budget and time). Every
RE in flight holds one of the 512 reorder slots, so the low ten bits of the
sequence number (``AGE_W``) order any two of them: ``a`` is older than ``b``
when ``(a - b) mod 1024`` is 512 or more. Ages exactly 512 apart would share
a reorder slot, so they never meet, and the arbiter and the engines treat
them as equal ages.

Each engine keeps the age of every record in its completion register file
beside its held bit and offers the LLR unit its oldest held record. The
offer (valid, age) is registered from the held state of the next cycle, so
it shows a record written in the cycle before and no longer shows one
granted in the cycle before. An offer stays until it is granted, and its age
only changes to an older record's. The dispatcher offers an erased RE in the
same way, with its tag's sequence number, and holds it until it is granted.

The arbiter of the LLR unit (``hsd_llr_arb``) compares the ages of the 17
offers all against all in one cycle and registers the oldest, the lowest
requester number on equal ages. It grants the registered winner in every
cycle that follows a cycle without a grant, so it grants at most every
second cycle and the LLR unit takes one RE per two cycles. The decision of
the cycle of a grant is never used, because the next cycle grants nothing,
and by the cycle after that the granted offer has moved on. An engine that
is granted reads its oldest held record from the register file, frees that
entry and drives the record in the next cycle, when the LLR unit takes it.
An erased RE's tag is taken in the cycle of its grant and waits one cycle
beside it, so both kinds reach the lanes two cycles after the grant.

Three rules follow and are checked by assertions:

* A grant is one-hot, goes to a valid offer and never follows a grant in
  the cycle before.
* A grant in cycle ``t`` goes to the oldest of the offers valid in cycle
  ``t - 1``, by their ages in that cycle.
* An offer that is the oldest valid offer in cycles ``t`` and ``t + 1`` is
  granted by cycle ``t + 2``. An older offer that appears in ``t + 1`` goes
  first.

Completions of different REs never meet on one entry, because a context
writes its entry only after the LLR unit has taken its last record. A record
written in the cycle of a grant to the same engine is not the one read,
because the grant reads the oldest entry that was held before that cycle.

Soft input
----------

A soft allocation (interface note, A priori stream) runs on the same data
path as a hard one. Each unit does its part for an RE whose configuration
has SOFT set, and a hard RE sees no change.

* Ingest takes the a priori stream on its own port and follows the soft
  descriptors pending on it in its own place in the queue, which allocation
  control keeps with each soft entry's first sequence number. The bytes go
  into a priori staging, a 64-entry RAM indexed by sequence number, so the
  stream can run up to 64 REs ahead of the oldest RE that ingest has not
  released. An RE leaves for rotation with its bytes, or with zeros and
  ZAPR when its a priori allocation ended early.
* A soft RE of two or more layers also leaves for the look-ahead unit, in
  order and filled as for rotation, as soon as its bytes are in or known to
  be missing (Look-ahead, below). A second reader of the staging RAMs passes
  every RE in order. It passes a hard RE without a read, reads a soft RE in
  the cycles that rotation's reader leaves free, or shares its read when
  both readers stand at the same RE, and keeps two REs for the unit as
  rotation's reader does. Rotation's reader never waits for the other at a
  hard RE, so hard REs leave for rotation in the same cycles as before. At
  a soft RE that the look-ahead reader has not passed it waits only while
  the look-ahead buffer is full, so the look-ahead reader is never behind it
  and the REs stay staged until rotation takes them.
* Ingest stamps each RE on a time base of its own, which stops for output
  stalls and also while the oldest RE waits for a priori bytes alone. An
  offset counter holds the cycles in which only that base stopped, and the
  RE's stamp is moved by the offset gained between its acceptance and its
  release, so the REs behind a late decoder keep their search time and the
  REs already released keep their finish-by times.
* Rotation turns each byte into a cost in metric units and a preferred bit,
  by level, adds the symbol costs to the partial distances of its first
  descent and ends it in the soft leaf, at one RE every 2 cycles with its
  latency of 16 cycles. A soft RE of two or more layers, erased or not,
  takes one look-ahead path entry when it sits in rotation's stage 4, 5
  cycles after rotation took it when nothing holds. While the entry is
  missing, stages 0 to 4 hold and stages 5 to 15 go on with a bubble
  behind them, so the REs ahead of the waiting one leave on time. With the
  dispatcher ready, every RE leaves 16 cycles after rotation took it plus
  the cycles it spent in stages 0 to 4 during such holds. The path's
  symbols take the place of the slices of levels L-1 to 1, so each center
  ``e_k = yh_k - sum R[k][j] s_j`` and the partial distances with their
  costs follow the path, and the RE ends in the soft leaf. A soft RE at
  L = 1 takes the soft leaf alone, and hard REs take no path.
* An engine stores the 32 costs of each context once. When it writes a
  level's lists it writes the level's in-phase and quadrature costs in
  zigzag order beside them, with the suffix minima of the quadrature costs,
  so the selection forms each column's and row's lower bound from its list
  entry and a masked minimum of the in-phase costs. For a soft RE the
  selection does not take the shortcut of the smallest live candidate,
  because the bounds no longer follow the increments. The level-0 lists
  hold ``A(t) + cI(t)``, and the leaf processor takes the leaf and each
  bit's counter-symbol from their minima. Each level of the first descent
  is set up by a selection with the descent's symbol taken out, which costs
  a soft RE one set-up turn more than a hard one (L in place of L - 1). The
  engine's top-up reach and the dispatcher's trim count it.
* The completion record carries the costs and preferred bits, and the LLR
  unit moves the clip radius of each bit by its cost, forms ``L_D`` and
  subtracts the aligned a priori LLR (a priori RAM, above). The status beat
  carries the ML bits in output order and ZAPR.

Look-ahead
----------

A soft RE's first descent above the leaf follows the look-ahead metric
(detection algorithm note, Look-ahead). The look-ahead unit
(``hsd_lookahead``, one instance) forms it beside QR and rotation, from what
QR has before it forms R and W: the group's exponent, channel columns and
Gram matrix in layer order, and then the group's order. Hard REs and soft
REs at L = 1 never enter it.

Records
   The unit holds ``LA_RECORDS`` (8) group records. QR takes one when it
   accepts a group whose allocation has soft input (``soft_en`` of
   ``qr_in_t``) and L >= 2, and raises ``qr_la_take`` in the cycle of that
   acceptance. It accepts such a group only in a cycle with ``la_qr_free``
   high, so a wait for a record holds QR's acceptance and never its
   pipeline. ``la_qr_free`` is registered and is high when fewer than
   ``LA_RECORDS`` records are taken and not yet freed, counting a take of the
   cycle before. The n-th take since reset takes record n mod ``LA_RECORDS``.
   QR writes the record twice, and neither write waits: the channel part
   (``qr_la_grp_valid``, ``la_grp_t``) once it has formed G, and the order
   (``qr_la_ord_valid``, ``la_ord_t``) once the order is final. Both carry
   the record number.

REs
   Ingest hands the unit every RE whose configuration has SOFT and L >= 2,
   in order, erased or not, on ``ingest_la_valid``, ``la_ingest_ready`` and
   ``ingest_la_re`` (``rx_re_t``, as to rotation), as soon as the RE is
   settled (its received vector and its a priori bytes are in, or it is
   erased or runs with ZAPR), independent of its release to rotation. The
   unit pairs REs with records in order, as rotation pairs them with W: an
   RE that is searched, or erased and last in its group, needs its group's
   record, and the unit takes it only once the record's channel part is
   written. Any other erased RE passes as a token with no work. The intake
   reads the record's channel part in the cycle it takes the RE, and the
   chain reads G and the order in the cycle it takes the RE's bundle, and
   neither reads the record again. The group's last RE, erased or not,
   frees the record in the cycle its bundle enters the chain, and the
   record's two written flags clear then, so a record taken again waits for
   its own writes. A group that never reached QR has no last RE in group
   and no record, and its erased REs pass as tokens.

Paths
   Every RE that the unit takes leaves exactly one entry, in order, in a
   FIFO of ``LA_PATH_DEPTH`` (64) entries (``la_path_t``): the symbols of
   levels L-1 to 1 of a searched RE's look-ahead descent, zeros for a
   token. Rotation takes one entry for every RE with SOFT and L >= 2 that it
   takes, in the stage that first needs the path, and holds that stage and
   the ones before it while the entry is not there. The unit takes no RE
   while 64 REs are between its intake and the FIFO's output, so the FIFO
   never overflows, and the admission limits keep that number at 40 or
   fewer.

The unit's reset is the block's reset, and it drops its records, its
pipeline and its paths with the rest.

Flow control
------------

Backpressure runs from the sinks through egress, the full reorder buffer, the
dispatcher, rotation and the admission limits to ``s_axis_tready``. Deadlock
cannot occur because an RE holds its reorder slot before it takes a context,
and the LLR unit's writes never wait on egress.

Admission bounds the work ahead of every RE. A hard RE is admitted while
fewer than 32 REs wait between ingest and dispatch, and a soft RE at
L >= 2 while fewer than 40 wait. The soft limit covers the wait of a soft RE in
minimum-residual order at line rate, which also waits for its look-ahead
path (about 141 cycles, or 34 REs). A hard RE keeps the hard limit, so hard
traffic is admitted exactly as without soft input. An output-pacing bucket of
256 bytes refilled at 16 bytes per cycle keeps REs from arriving faster than
egress can send them, and the LLR bytes accepted and not yet sent stay within
64 bytes per node of the RE's cap. With these limits the REs ahead of any RE
drain within four cycles per node of its cap. The first RE of a group also
waits until QR has taken every group ahead of it, which keeps small groups at
QR's rate (Rate and latency budget).

Budget and time
---------------

The pool lends nodes from REs that finish early to REs that need more, within
``P + B <= POOL_MAX``. An RE starts with its own average budget. A context
that has nearly spent its grant asks for a top-up of up to 32 nodes, and the
dispatcher serves one such request per cycle, engines in turn, so the pool
goes to the REs that run short rather than to the first ones dispatched.
When the finish-by time trims a grant below the average budget, the rest of
that budget goes to P at dispatch, as far as the ceiling allows, and the RE
never asks for a top-up. A completion, a dispatch and a top-up in one cycle
are applied in that order. The completion and the dispatch share one clamp,
because B does not change between them.

The dispatch is the load into an engine context. The load register forms
the trim in every cycle for the RE that it will hold in the next one, from
that RE's finish-by time and the time base plus one, so an RE that waits
there for a context loads with a grant formed for its own load cycle. The
trims of the RE in the input register and of the RE already waiting are
formed side by side, and the handshake only picks one. The trim counts the
turns that start before the finish-by time, the first of them at most four
cycles after the load, and takes off the S set-up turns that the RE will
spend, ``L - 1`` for a hard RE, L for a soft one and one at L = 1:

* with at least ``A + 1 - L + S`` turns the grant is A;
* with at most ``S + 1`` turns it is the floor L, and an RE at the floor
  below A or at its cap sets up level 0 alone (Data path);
* otherwise it is ``L - 1 + turns - S``.

A trimmed RE therefore ends on its grant, and only a later cap broadcast can
cut it. A cap broadcast that lowers the C' of the RE moving into the load
register, or of the one waiting there, holds its load in the cycle of the
broadcast and the next, until a trim formed from the lowered finish-by time
is in place, so the engine never applies a broadcast under a grant formed
before it. The input register still passes an RE on in the second cycle
after it takes it, so REs load one every two cycles as before.

A context is in its tail from the turn that starts with its node count at
its average budget. The bound unit forms the switch in stage 1 from the
context's count and A. Above the leaf level it then hands D to the selection
as the base and as both radii of the level and passes the pending node only
below D, so the enumeration and the turn rules need no change. The leaf
level keeps its usual test. The completion record sets TAIL when a budgeted
RE counted more nodes than A.

Each context keeps the grant that it held when its turn in flight entered
stage 1, and the turn ends the search when the count reaches that grant. A
top-up that lands later counts from the next turn. The completion record
carries both grants, the grant of the last turn for GRANT and the grant with
every top-up for the pool's credit. A context asks for a top-up only while
its grant is below its reach, which is its count plus the turns that start
before its finish-by time, counted from the start of its turn in flight,
less the set-up turns still to come. The reach stays the same from turn to
turn, so a waiting request keeps the need it was raised with, unless a cap
broadcast moves the finish-by time while it waits. A context that skipped
its set-up never asks, because its grant is below A or at its cap. A
context's request drops in stage 4 of the turn that ends its search, and in
stage 3 of a turn that reaches its grant, so no top-up is served to it from
the cycle after its last turn on.

Each budgeted RE also has a finish-by time, ``arrival + 4 C' + 120``. Ingest
broadcasts the cap of every budgeted allocation that starts, and every RE
already accepted takes the smaller cap, so an RE ahead ends in time for the
REs behind it. The broadcast carries the sequence number of the next RE to
be tagged, and dispatch applies it to every RE below that number. A time
stamp cannot decide this, because a soft RE's stamp is moved at release and
can then lie past a broadcast made after the RE was accepted. The time base stops while an output is stalled, so a sink
stall does not eat the search time of REs that wait behind it, but a
stalled cycle that takes a received vector, and the cycle after it, still
count, and ingest takes at most one received vector every second cycle
during a stall. REs accepted in a stall are then stamped at least two
counts apart, and their finish-by times never come faster than the LLR
unit takes completions.

A budgeted RE is not admitted while an unlimited allocation ahead of it is
still in the block. An unlimited RE can search up to the node limit, about
a million cycles, and every RE behind it waits for it in order, so its
latency bound would otherwise be lost. Such an RE's latency then starts
once the unlimited allocation has left.

Allocation control marks a queue entry when ingest takes an unlimited
allocation and clears the mark when egress reports that allocation done. The
OR of the marks goes to ingest from a flop (``ctrl_ingest_budget_hold``), so
the hold rises two cycles after the take pulse and falls two cycles after the
done pulse. Ingest forms its admission a cycle ahead from the hold of that
cycle, and the first budgeted received vector can be taken three cycles after
the done pulse. The hold never stops the REs of an unlimited allocation, and
ingest takes all of them before it starts the next allocation, so the hold
always falls once they have left.

Errors on the input stream
--------------------------

Ingest checks every beat against the descriptor. A broken symbol or
allocation ends with erased REs, which take the normal path in order and
leave with zero LLRs and the erasure flag, so the output always carries the
REs that the descriptor announced. A group that never reached QR sends no
``last_in_group``, so it holds no R store entry or W. A flagged beat that
matches a later pending descriptor skips the ones ahead, whose REs all leave
erased.

Rate and latency budget
-----------------------

================================ ==============================================
figure                           value
================================ ==============================================
cycles per RE at line rate       384 MHz / 91.728 M = 4.186
engine turns per RE              16 x 4.186 = 67.0
turns needed at budget 64, L = 4 64 - 3 (first descent) + 3 (set-up) + 1 (completion) = 65
QR                               one group per 16 cycles in every order mode,
                                 4 cycles per RE at G = 4
QR latency from the pilot beat   64 cycles in natural and sorted order,
                                 97 in minimum-residual order
ingest                           one beat per cycle, 2 cycles per RE at G = 4, L = 4
rotation, LLR unit               one RE per 2 cycles
egress at L = 4, 256-QAM         2 beats per RE
reorder depth                    512 slots; a cap-512 RE holds its context 2,048 cycles
================================ ==============================================

QR takes a group with its first received vector, the pilot, in the cycle
after the pilot beat. Groups leave QR in order and at least two cycles
apart, so each group leaves at the later of its pilot beat plus its mode's
latency from the table and two cycles after the group ahead of it. A natural
or sorted group that follows a minimum-residual group by 16 cycles therefore
leaves 83 cycles after its pilot, and no group leaves later than 97.

A group arrives in ``L + G`` beats, fewer than QR's 16 cycles at group 4
and 6 and at group 12 below four layers. Neither the limits of REs nor the
byte limits hold such groups to QR's rate, and a burst of them at a small
cap would otherwise queue in front of QR, and its last groups would reach
dispatch long after their finish-by time. Ingest therefore admits the first
RE of a group only after QR has taken every group ahead of it. QR is then
ready again at most 15 cycles after the pilot beat, which is 14 cycles later
than when QR is idle, so while its outputs are ready the group leaves QR at
most 111 cycles after its pilot beat, and rotation's 16 cycles follow.
The rule holds only a pilot and only while QR is busy, so QR still takes a group every 16 cycles when the input
runs at line rate.

In the group-4 bursts at the smallest cap of the directed latency tests,
every pilot after the first waits the full 14 cycles. Without the rule the
last groups of these bursts reached an engine up to 184 cycles after their
beats.

The latency target is 4 x cap + 200 cycles from an RE's last input beat while
the sink is ready. Arrival is the cycle of the RE's received-vector beat, so
the wait before dispatch and the search both come out of ``4 C' + 120``, and
when C' = C the finish-by time leaves 80 cycles for the path behind the
engine. The table gives each step of that path at most, as the RTL is
pipelined, for an RE cut at its finish-by time F.

========================================== ==========
step                                       cycles
========================================== ==========
cut turn starts at or after F (turn grid)  3
completion turn writes the record          4
offer register                             1
arbiter decision and grant                 2
record read from the register file         1
LLR unit, both halves                      8
reorder write to the RE's last beat        6
partial last beat waiting for the next RE  16
wait behind older completions              35
total                                      76
========================================== ==========

Unloaded the path takes at most 25 cycles, or 41 when the RE's last beat waits for
the next RE to fill it. Completions reach the LLR unit oldest first, one
every 2 cycles, so an RE cut at F waits in the arbiter only for older REs
that ended near F and have not yet been taken. Their finish-by times are at
least one count apart, and two during a stall, and the admission limits
before dispatch bound how many of them end together, at most 39. The densest
case we know without a stall is 39 soft rank-2 REs at group 12 that arrive in 44
cycles, three groups of 12 and three REs of a fourth with two column beats
before each group, and are all trimmed behind 64 busy contexts. The last of
them waits 2 x 38 - 44 + 3 = 35 cycles, where the 3 is the turn grid, so 76
of the 80 cycles are used. A 40th RE can be admitted as the 39th leaves,
and its 2 x 39 - 45 + 3 = 36 cycles use 77. Each further RE adds a cycle until the fourth
group is full, so the same case fits the 80 cycles up to a limit of 44 REs.
``test_latency_densest_burst`` runs this case with the 31 REs of the hard
limit, and the other directed tests of ``dv/top/test_latency.py`` run the
other cases of the review. ``test_latency_densest_burst_soft`` runs the
case with 39 soft REs, whose worst took 554 cycles against 584.

At the smallest caps an RE can reach its engine after its finish-by time.
A load with at most ``S + 1`` turns left before F gets the grant floor of L
nodes. With C = A = L, as in the bursts below, the RE then sets up level 0
alone and takes its first leaf, which ends it on the grant. At cap 1, F lies
124 cycles after the RE's beat while the way to the load alone can take 141,
so the table above does not cover such an RE. Its path counts from the beat
instead, and the second table gives each step at most for an RE in
minimum-residual order at group 12.

=========================================== ================
step                                        cycles
=========================================== ================
QR wait, QR, rotation and dispatch          14 + 97 + 16 + 3
rotation behind earlier REs of its group    11
first set-up turn starts after the load     4
set-up turn of level 0                      4
first leaf turn, which reaches the grant    4
completion turn to the RE's last beat       22
partial last beat waiting for the next RE   16
wait behind older completions               0
total                                       191
=========================================== ================

The REs of a group arrive one a cycle and rotation takes one every 2
cycles, so the last of 12 waits 11 cycles more than the pilot (3 at group 4,
5 at group 6). The completion turn and the steps after it are those of the
first table. REs loaded this late leave rotation in order, at least 2 cycles
apart, and the REs of one allocation share S, so they reach the LLR unit in
order no faster than it takes them. We have not bounded the arbiter wait
when allocations of different S meet here.

The bound is ``4 C + 200``, so the margin is ``4 C + 9``. The worst case is
191 cycles against 204 at C = 1, and with C = L a rank-2 RE keeps 17 cycles
and a rank-4 RE 25. A soft RE in minimum-residual order also waits for its
path (below) and keeps 13 and 21. An RE at the floor with ``A = L`` below its
cap keeps its S set-up turns and needs ``187 + 4S`` cycles, but its cap is
at least ``S + 1``, so a hard RE keeps at least 17 cycles and a soft RE in
minimum-residual order 13. A larger cap moves F and the bound later while
the path stays the same.

A soft RE at L >= 2 also waits for its look-ahead path, which rotation
takes in its stage 4, 5 cycles after it takes the RE. QR writes the
record's channel part 8 cycles after the pilot beat and the order as the
table gives. Ingest offers the pilot to the look-ahead unit once that
record is in, the intake takes ``LA_PRE_LATENCY`` (14) cycles and the
bundle waits for the order, and the chain takes ``LA_CHAIN_LATENCY`` (22)
cycles from the later of the bundle and the order to the path, which
reaches rotation in the next cycle. The table gives the path of a group's
first RE in cycles from its pilot beat, with QR idle and its outputs ready,
as the RTL gave them at L = 4, group 4, in the smallest-cap case below
(read from the path handshake by a probe that is not part of the tests). A
wait for QR moves every row by the same number of cycles.

==================== ============ =========== ============ ===========
order mode           order known  path ready  path needed  path early
==================== ============ =========== ============ ===========
natural              2            47          70           23
sorted               36           58          70           12
minimum-residual     85           107         103          -4
==================== ============ =========== ============ ===========

Later REs of the group follow at least 2 cycles apart through both the
look-ahead unit and rotation, so they keep the first RE's margin. In
minimum-residual order the path comes 4 cycles after rotation needs it.
While the RE in stage 4 waits, rotation holds that stage and the ones
before it, and the REs ahead of it leave on time, so the RE and those
behind it are 4 cycles later. For the second table this adds 4 cycles to a
soft RE in minimum-residual order, 195 in all, which keeps 13 cycles below
the bound at C = L = 2 and more at larger C. The directed tests of
``dv/top/test_latency_soft.py`` run the soft smallest-cap cases, cap = L at
L = 2, 3 and 4, groups 4, 6 and 12, in each order mode.

A soft RE whose a priori bytes come after its group has left QR finds W and
the order there. Ingest offers it 3 cycles after its last a priori beat, and
its path is ready 14 + 2 + 22 + 1 = 39 cycles after the offer, while
rotation takes it at once and needs the path 5 cycles later. Rotation holds
it about 34 cycles, and its bound counts from that beat, so it needs about
3 + 39 + 11 + 3 + 4 + 4 + 4 + 22 + 16 = 106 cycles of its 4 C + 200. REs
behind it in order wait with it, and their bound counts from the same
beat.

At group 12 a group needs 24 cycles in rotation against QR's 16, so in a
burst the REs of later groups also wait behind earlier groups. The table
does not bound that wait, and the group-12 bursts below measure it. The
bursts run behind 64 contexts that a cap broadcast cuts, so their REs load
after F with the grant L. The worst latencies in cycles were measured on
the RTL (``make top-latency``). The partial-beat cases
send the pilot of a rank-1 allocation at cap 1, RE 1 100 cycles later and
REs 2 to 11 every 15 cycles, one cycle less than the hold, so a hold that
restarted at every appended RE would keep the pilot's beat waiting for all
of them.

========================================== ========== ====== ======== ======
directed test                              L, cap     group  worst    bound
========================================== ========== ====== ======== ======
``test_latency_cap1_burst``                1, 1       12     190      204
``test_latency_cap1_burst_group4``         1, 1       4      175      204
``test_latency_cap2_burst``                2, 2       12     178      208
``test_latency_cap2_burst_soft``           2, 2 soft  12     178      208
``test_latency_cap2_burst_group4``         2, 2       4      168      208
``test_latency_cap4_burst_group4``         4, 4       4      166      216
``test_latency_cap4_burst_group4_soft``    4, 4 soft  4      166      216
``test_latency_cap1_behind_soft_group``    1, 1       12     185      204
``test_latency_partial_hold``              1, 1       12     158      204
``test_latency_partial_hold_group4``       1, 1       4      158      204
========================================== ========== ====== ======== ======

Every case in the table passes. The cap-1 burst at group 12 comes closest
to its bound, with 190 cycles against 204. Every figure also stays within
the 191 cycles of the second table, and the group-4 figures stay within it
even when the rotation wait is taken as 3 cycles in place of 11. Before the
set-up skip the soft rank-2 case took 182 cycles, the hard rank-4 case 174
and the soft rank-4 case 178, which is the ``4 (S - 1)`` cycles of the
set-up turns above level 0. In ``test_latency_cap1_behind_soft_group`` a
hard cap-1 allocation at group 12 follows a soft rank-2 group in
minimum-residual order at once, and its REs wait with the soft group for
its look-ahead path (design review LR4).

The soft smallest-cap cases of ``dv/top/test_latency_soft.py`` run a burst
of 36 soft QPSK REs with AVG = CAP = L behind 64 cut contexts, as
``test_latency_cap2_burst_soft`` does. Their worst latencies in cycles
(``make top-latency_soft``), with natural and sorted order alike:

=========== ================= ================= ================= ======
L = cap     group 4           group 6           group 12          bound
            nat./sort./res.   nat./sort./res.   nat./sort./res.
=========== ================= ================= ================= ======
2           132 / 132 / 168   140 / 140 / 176   142 / 142 / 178   208
3           142 / 142 / 178   139 / 139 / 175   139 / 139 / 175   212
4           130 / 130 / 166   132 / 132 / 168   136 / 136 / 172   216
=========== ================= ================= ================= ======

Minimum-residual order takes about 36 cycles more than the other two,
because a soft RE's path waits for the order at 85 cycles after the pilot
and QR leaves such a group 33 cycles later than a natural or sorted one.
Every case keeps at least 30 cycles below its bound.

The two partial-beat cases pass as well. Egress holds a partial beat for at
most 16 cycles from its first byte (interface note, LLR stream). RE 1 comes
100 cycles after the pilot and joins the pilot's partial beat, which leaves
158 cycles after the pilot's received vector at both group sizes.

Latency at high SNR
-------------------

The worst latency grows with SNR, although a 30 dB RE needs few nodes. We
timed every RE of the throughput runs at each handshake on its path
(``make measure HSD_FULL=1 HSD_MEASURE_WAITS=1``) on the RTL before the tail
rule. The table gives the mean cycles per stage over the four copies at
group 4.

=============================== =============== ===============
stage                           10 dB           30 dB
=============================== =============== ===============
ingest staging and QR           102             103
rotation                        23              21
dispatch                        5               3
search                          270             139
reorder buffer and egress       161             1,067
nodes per RE, mean and highest  64.2 and 164    31.2 and 512
worst RE latency                811             2,199
=============================== =============== ===============

At 10 dB every RE spends its own budget, so the pool stays nearly empty and
no RE runs far past 64 nodes. At 30 dB most REs end well below it and
return the rest to the pool, which fills to POOL_MAX, and the few hard REs
draw top-ups up to their cap. Such an RE searches at one node every four
cycles, 2,067 cycles for 512 nodes, and in-order egress holds every RE
behind it in the reorder buffer. The worst RE at group 4 and 30 dB is such
an RE itself, and at group 12 it is one that waited 1,418 cycles behind
another. Ingest, QR, rotation and dispatch take the same time at every SNR
and no admission limit binds, so there is no stall to remove. The finish-by
time ends the search of every RE by ``arrival + 4 C' + 120``, which keeps
these REs within the bound.
The wait shrinks only where the pool lends less to a single RE, which is a
question for the budget rule.

With the tail a hard RE stops spending nodes once no node below its ML
distance is left, and the worst latency at 30 dB fell from 2,199 to 1,974
cycles at group 4, and stayed at 2,187 cycles at group 12 (``make measure
HSD_FULL=1`` on the RTL of release 1.0). With the oldest-first arbiter the
same run gives 1,937 and 2,188 cycles.

Timing
------

The engine's loop is the block's critical timing. Each context's next
operands are picked a cycle ahead, because the rotation of contexts is fixed,
so no context multiplexer sits in front of the stage-1 products. Stage 3
takes its position, configuration and leaf bits from registers that stage 2
fills in the same way. Only stage 4 and a load write these fields, and a load
lands on a free context, which has no turn in stage 3. The leaf processor's
compare and minimum chain then starts at a flop.

The leaf processor holds each context's ML point, counter distances and
radius state in place, about 1,400 bits a context. Stage 3 writes the point
and stage 4 the spheres, each for its own context alone. The state of the
context that enters stage 1 is read a cycle ahead into a stage-1 view, with
the spheres that its stage 4 writes in that cycle and the reset of a load,
and the view moves on into a stage-2 view. The bound unit and the completion
record read the two views without a context select. The views are the only
leaf state that loads every cycle (2,720 flops), and the held state loads
only on a leaf or a radius update.

We kept the stage-2 view in flops. Read through a context select instead, it
made the engine larger and put the select on its worst path. A register file
behind ``hsd_ram_1r1w`` does not pay either, because four entries fill a
sixteenth of a 64-row tile and the read of the context ahead would need a
bypass of the write in the same cycle.

The set-up of a new level compares the center with each multiple of r beside
the subtraction that forms its offset, so the zigzag order does not wait for
a sum and its zero test. The negated multiples for these compares are formed
in stage 1. At the default aim of 0.95 the worst engine path was then the
leaf processor's stage 3, from the point of its context to the gain of a new
ML point, and with soft input it ends in the leaf's counter registers. Built for the full period (``make synth-unit UNIT=hsd_engine
SYNTH_AIM=1``), the engine kept +58 ps, from the context count to the
position that stage 4 writes back, on the RTL before the leaf's unread
forcing of counter distances was dropped.

Each engine registers the time base where it enters, together with the step
that ingest takes at the same edge, because the time base stops while an
output stalls. The copy is reset with the time base and equals it in every
cycle, so the lateness test and the top-up need are unchanged, and the wire
from ingest into the sixteen engines ends at a flop. The lists of a new
level are written into their register file in stage 4 from registers, so
the squares of stage 3 end at flops rather than at the macro pins. The
context's next turn reads them a cycle after the write.

In QR the stall that holds every register comes from a flop, and a wide sum
is not left in one step with a product where the schedule has room. The
Cholesky rows take their updates off in two halves over two steps, the order
tree forms its products with u for each half of u, and the W chain of the
minimum-residual order subtracts in two halves with the upper one formed for
both borrows. The scaled v of the order tree is split near its middle, so
that both of its products with the reciprocal are short. None of this
changes QR's latency. The worst QR paths are now the products of the W
chain.

============================= ========= ================================================ ==================================
synthesis at the ASAP7 SS     slack     worst path                                       run
corner, 2.604 ns
============================= ========= ================================================ ==================================
one engine, aim 0.95          +173 ps   into the leaf's counter registers                ``make synth-unit UNIT=hsd_engine``
QR, aim 0.95                  +153 ps   ``u_select.best_rec_q`` to                       ``make synth-unit UNIT=hsd_qr``
                                        ``u_select.u_wchain.hm_re_q``
whole block, aim 0.95, high   +69 ps    an engine's ``u_topup.topup_req_q``              ``make synth``
effort                                  to its output port
                                        ``engine_dispatch_topup_req``
============================= ========= ================================================ ==================================

Synthesis spends any spare time on area, so a run built for the full period
settles near zero slack unless its logic is far shorter than the period.
Every synthesis target therefore builds for 95% of the period and reports its
slack against the full period, so a unit that meets keeps about 130 ps for
the wires of its layout. Every unit keeps at least +133 ps in its own run, and
the README lists the figures of each. The whole block keeps less, because it
builds the engine once for its sixteen places and times it with the longer
wires of the whole die, and its slack swings by tens of picoseconds between
nearby versions of the RTL. With the time base registered but the lists
still written in stage 3, the path from the squares of stage 3 to the
register file's pins missed the clock by 79 ps, where the engine's own run
kept +146 ps. With the lists written in stage 4 the block kept +68 ps, and
after the completion order and ingest's stall rule it missed by 26 ps on the
same squares, now ending at the stage-4 list register. Built with high
effort, which ``make synth`` now uses, the block kept +78 ps before soft
input, with its worst path in QR from the stall register to the W chain.
With soft input it keeps +69 ps, and its worst path ends at an engine's
output port, which synthesis times with an estimated share of the period
because it builds the engine once. The next paths inside an engine keep
about +100 ps.
