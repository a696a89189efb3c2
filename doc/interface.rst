Interface
=========

Himalaya-SD has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``, released inside the block through a reset synchronizer. Data
enters on one AXI4-Stream port, leaves on two, and software configures the
block over APB4. An allocation can also take a priori LLRs from the channel
decoder on a second input port and return extrinsic or a posteriori LLRs
(soft input). The arithmetic behind the LLRs is fixed in the detection
algorithm note.

Ports
-----

========================= ===== ===== ============================================
port                      dir   width use
========================= ===== ===== ============================================
``clk``                   in    1     clock, 384 MHz
``rst_n``                 in    1     reset, active low, asynchronous assertion
``paddr``                 in    12    APB4 byte address
``psel``, ``penable``     in    1     APB4 select and enable
``pwrite``                in    1     APB4 write
``pwdata``                in    32    APB4 write data
``pstrb``                 in    4     APB4 byte strobes, must be all ones
``pprot``                 in    3     APB4 protection, ignored
``pready``                out   1     APB4 ready
``prdata``                out   32    APB4 read data
``pslverr``               out   1     APB4 error
``s_axis_tvalid``         in    1     input stream
``s_axis_tready``         out   1
``s_axis_tdata``          in    128   one channel column or one received vector
``s_axis_tuser``          in    24    beat kind, symbol, flag, noise variance
``s_axis_tlast``          in    1     last beat of an OFDM symbol
``s_axis_apr_tvalid``     in    1     a priori stream
``s_axis_apr_tready``     out   1
``s_axis_apr_tdata``      in    128   sixteen 8-bit a priori LLRs
``s_axis_apr_tuser``      in    9     first-beat flag, allocation number
``s_axis_apr_tlast``      in    1     last beat of an allocation
``m_axis_llr_tvalid``     out   1     LLR stream
``m_axis_llr_tready``     in    1
``m_axis_llr_tdata``      out   128   sixteen 8-bit LLRs, byte 0 in bits 7:0
``m_axis_llr_tkeep``      out   16    valid bytes, always contiguous from byte 0
``m_axis_llr_tlast``      out   1     last beat of an allocation
``m_axis_llr_tuser``      out   4     allocation tag
``m_axis_stat_tvalid``    out   1     per-RE status stream
``m_axis_stat_tready``    in    1
``m_axis_stat_tdata``     out   128   status beat
``m_axis_stat_tlast``     out   1     last RE of an allocation
``irq``                   out   1     error interrupt, level, active high
========================= ===== ===== ============================================

Once the block has left reset, APB accesses complete with no wait state
(``pready`` high in the access phase). ``pslverr`` is raised on a refused
write. Reads of undefined addresses return 0 without an error, and writes to
them are ignored. PUSH reads 0, and writes to read-only registers are
ignored without an error.

The top level has one parameter. ENGINES (1 to 16, default 16) sets the
engines built. Builds with fewer keep every rule of this note but not the
rate, accuracy and latency figures, and serve gate-level tests.

Input stream
------------

An allocation covers ``NPRB`` PRBs from ``FIRST_PRB`` over ``NSYM`` OFDM
symbols. Each symbol arrives group by group in frequency order. A group of G
subcarriers (4, 6 or 12) sends L channel-column beats, column l for layer l,
then its G received-vector beats in subcarrier order. A symbol has
``12 NPRB / G`` groups and ``12 NPRB / G x (L + G)`` beats, and its last
beat has ``tlast``.

Both beat kinds hold four antennas. Antenna a sits in bits ``32a+31:32a``,
with the in-phase part in the low 16 bits and the quadrature part in the
high 16 bits, both two's complement.

========== ===========================================================
tuser bits meaning
========== ===========================================================
2:0        beat kind: 0 to 3 channel column of that layer, 4 received
           vector; 5 to 7 are misordered beats
6:3        symbol index within the allocation, 0 to NSYM-1
7          first beat of the allocation
23:8       received vector: noise variance, ``nv_e`` in 23:20 and
           ``nv_m`` in 19:8, ``sigma^2 = nv_m 2^nv_e``
15:8       first beat of the allocation: the allocation number
========== ===========================================================

The first beat of an allocation is column 0 of the first group of symbol 0
and carries the flag and the allocation number. Ingest starts the oldest
pending descriptor only on a flagged beat whose allocation number matches
the descriptor's. Beats before such a beat are dropped. A flagged beat with
another number is compared with the numbers of the other pending
descriptors, oldest first. When one matches, every descriptor ahead of it is
skipped: each of their REs leaves erased, in order, MISORDER is set once for
each skipped allocation, and the flagged beat starts the matching
allocation. Only a flagged beat that is channel column 0 of symbol 0 can
start or skip. A skipped allocation broadcasts no cap. When none matches,
the beat sets MISORDER and is dropped with what follows it until the next
flagged beat. This keeps a lost or surplus
beat from pairing later data with the wrong descriptor, and lost data never
holds up the allocations behind it.

``s_axis_tready`` is low in reset, while CTRL.ENABLE is 0, while no
allocation is open and no descriptor is pending, and while a received
vector cannot be admitted. A received-vector beat is admitted only when all
of these hold:

* fewer than 32 REs are between ingest and dispatch, or fewer than 40 for
  a soft RE at L >= 2;
* the output-pacing bucket holds the RE's ``L Qm`` bytes; the bucket is full
  (256 bytes) after reset and each cycle becomes
  ``min(256, bucket - taken + 16)``;
* the LLR bytes accepted but not yet sent, plus the RE's own, are at most
  ``64 C`` for the RE's cap C (unlimited REs: 32,768);
* no received vector was admitted in the cycle before while ingest's time
  base was stopped in that cycle, that is, while either output was stalled
  (``tvalid`` high and ``tready`` low) or ingest's oldest RE waited for a
  priori bytes alone (detection algorithm note, section on the finish-by
  time);
* for an RE of a budgeted allocation, no unlimited allocation that ingest
  has started is still held, that is, every RE of an unlimited allocation
  ahead of it has left the block;
* for the first RE of a group, every group that ingest handed to QR in an
  earlier cycle was also taken by QR in an earlier cycle. Ingest hands a
  group to QR in the cycle that takes the group's first RE, received or
  erased, when all of the group's channel columns have arrived.

QR takes at most one group every 16 cycles. A group arrives in ``L + G``
beats, which is fewer at group 4 and 6 and at group 12 below four layers.
The last rule holds such groups to QR's rate, so that a burst of them never
queues in front of QR.

Stream errors
~~~~~~~~~~~~~

Inside an allocation ingest expects the beats in the order above. Every RE
that the descriptor announces leaves the block exactly once, searched or
erased, so the output always carries the allocation's full RE count. An
erased RE leaves in its place with all-zero LLRs and the ERAS status flag.

* A flagged first beat inside an allocation closes it. The REs not yet
  received are erased, and the flagged beat is then handled as the start
  of the next allocation, with its own skip or drop events. An allocation
  is open from its first beat until its last symbol ends, also while
  beats are being dropped. A close is one MISORDER event when the
  allocation was taking beats in order. A close while beats are being
  dropped is no further event, because the loss behind it has already
  been counted beat by beat, so a lost beat counts the same in the last
  symbol as in any other.
* ``tlast`` on a beat that is not the symbol's last sets SHORT. The symbol's
  REs not yet received are erased, and the next beat is expected to be the
  first of the next symbol. After the allocation's last symbol the
  allocation ends.
* The symbol's last beat without ``tlast`` sets NOTLAST, and the symbol is
  closed by its count.
* Any other beat that is not the one expected (wrong kind, wrong symbol
  index) sets MISORDER and is dropped, and so is every beat after it until
  channel column 0 of a symbol of the allocation after the one that was
  expected when the misordered beat came, whose REs in between are erased,
  or a flagged first beat.

A dropped beat is a MISORDER event and nothing else. Its ``tlast`` is
ignored, so it neither ends a symbol nor sets SHORT or NOTLAST. When the
beats dropped after a misordered beat run to the end of the last symbol,
the allocation stays open until the next flagged beat closes it.

A group whose channel columns all arrived has an R store entry and a W, and
its last RE carries ``last_in_group`` whether it is searched or erased. The
REs of a group whose columns did not all arrive are erased, and none of them
carries ``last_in_group``. Ingest sends at most one RE per cycle to rotation,
erased or not, and erased REs count against the admission limits like the
others.

A priori stream
---------------

An allocation whose descriptor has SOFT set takes one a priori LLR for each
of its coded bits on ``s_axis_apr``. The bytes come in the order and packing
of the LLR stream: RE order, layers in original order, each layer's bits in
NR order, densely packed from byte 0 of ``tdata``. An allocation of N REs
therefore has ``N L Qm`` bytes in ``ceil(N L Qm / 16)`` beats. It starts on
a new beat, its last beat has ``tlast``, and the bytes of that beat past
the count are ignored. A byte is ``L_A = ln P(b=0)/P(b=1)``, two's
complement with FA fraction bits, and -128 is read as -127. An allocation
without SOFT takes nothing from this port.

========== ==========================================================
tuser bits meaning
========== ==========================================================
7:0        first beat of the allocation: the allocation number;
           any other beat: its index within the allocation modulo 256
8          first beat of the allocation
========== ==========================================================

The first beat has index 0, so the beat after it carries 1 and the 257th
beat carries 0 again.

The stream has its own place in the descriptor queue. A soft descriptor is
pending on the a priori stream from its push until the last beat of its a
priori allocation is taken or the allocation is closed, skipped or ended
early, whatever the input stream has done with the same allocation. Hard
descriptors are never pending on it. The match,
skip and drop rules of the input stream apply to the soft descriptors
pending on the a priori stream:

* A flagged beat whose number matches the oldest of them starts it.
* A flagged beat that matches a later one skips every soft descriptor ahead
  of it. Each skipped allocation sets AMISORDER once, and every one of its
  REs leaves erased.
* A flagged beat that matches none sets AMISORDER and is dropped with every
  beat after it up to the next flagged beat.
* A flagged beat while an a priori allocation is open closes it with one
  AMISORDER event. Its REs whose bytes are not all in leave erased, and the
  beat is then handled as above.
* A beat without the flag while no a priori allocation is open is dropped
  and is one AMISORDER event, as on the input stream. The allocations
  behind a lost flagged beat, hard ones included, wait until a later
  flagged beat matches, because their REs are released in order.
* A beat without the flag whose index is not the one expected sets
  AMISORDER once and ends the allocation on this stream. Its REs whose
  bytes are not all in run with zero a priori and carry ZAPR, and the beats
  after it are dropped, each an AMISORDER event, up to the next flagged
  beat. A lost or repeated beat therefore never shifts bytes onto the
  wrong bits.
* ``tlast`` on a beat before the allocation's last sets ASHORT and ends the
  allocation on this stream. Its REs whose bytes are not all in run with
  zero a priori and carry ZAPR. An RE that is erased on the input stream
  stays erased and carries no ZAPR.
* The allocation's last beat without ``tlast`` sets ANOTLAST, and the
  allocation is closed by its count.

An RE of a soft allocation is released to rotation only when both of its
inputs are settled: its received vector is in or the RE is erased on the
input stream, and its bytes are in or its a priori allocation has ended by
one of the rules above. An RE erased on the input stream still waits for
its a priori bytes, which keeps both streams in step, and an RE erased on
either stream leaves erased.

A flagged beat is matched against the pending soft descriptors as soon as
it is presented, so a skip or a close takes effect, and erases the REs it
ends, even while the beat itself must still wait for the window below.
Otherwise the REs of a skipped allocation would hold the window shut and the
beat could never be taken.

The two streams run independently within these limits:

* An a priori beat is taken only when every RE whose bytes it carries has a
  sequence number below ``R + 64``, where R is the sequence number of the
  oldest RE that ingest has not released, as it stands at the start of the
  cycle. Sequence numbers count every RE of every pushed allocation in push
  order, so they are known before the input stream reaches an allocation.
  The window compares them modulo 2^20, which exceeds the REs of 16
  allocations.
* Received vectors of an RE that waits for a priori bytes count in the 40
  REs between ingest and dispatch that a soft RE is admitted behind, so the
  input stream can run at most 40 REs ahead of the a priori stream.
* At L >= 2 a soft group also holds one of the eight look-ahead records from
  QR's acceptance until its last RE, which needs its a priori bytes first,
  leaves for the look-ahead chain, and the first
  RE of a group is admitted only after QR has taken the group ahead. The
  input stream can therefore run at most nine groups ahead, 36 REs at
  group 4.

A source that holds one stream until the other has finished an allocation
of more than 36 REs therefore stalls, and a decoder must be able to send an
allocation's a priori bytes while the channel estimator still sends its
received vectors.

``s_axis_apr_tready`` is low in reset, while CTRL.ENABLE is 0, while no soft
descriptor is pending on the a priori stream, and while the beat's REs lie
outside the window above. Otherwise it is high, also while beats are being
dropped.

An RE's finish-by time counts from the cycle its received vector was taken,
moved later by every cycle in which ingest's oldest RE waited for a priori
bytes alone between that cycle and the RE's release (detection algorithm
note, section on the finish-by time). Its latency bound counts from the
later of its own last beats on the two streams and the last a priori beat
of every RE ahead of it.

LLR stream
----------

LLRs leave in RE order. Within an RE the layers come in their original order
and each layer's bits in NR order, b0 first, so an RE gives ``L Qm`` bytes.
Bytes are packed densely, byte 0 first. An allocation starts on a new beat,
and its last beat has ``tlast``. Egress holds a partially filled beat for at
most 16 cycles, counted from the cycle in which it stages the beat's first
byte, and an RE that joins the beat does not restart the count. When no
further RE of the allocation is ready by then, it sends the beat with the
valid bytes marked in ``tkeep``, and the next RE starts a new beat. A beat
whose 16 cycles have passed while the sink is not ready takes no further
bytes and leaves when the sink takes it. ``tkeep`` is therefore contiguous
from byte 0 but can be partial on any beat. ``tuser`` is the allocation tag
on every beat.

An LLR is ln P(b=0)/P(b=1), two's complement with F fraction bits, at most
the clip level in magnitude, and never -128. An allocation with SOFT sends
the extrinsic LLR ``L_E = L_D - L_A`` by default and the a posteriori LLR
``L_D`` when POST is set, both clipped to the clip level as the detection
algorithm note gives them. A searched RE's a posteriori LLRs, and every LLR
of a hard allocation, carry the sign of the RE's hard decision. An
extrinsic LLR need not, so the status beat carries the hard bits.

Status stream
-------------

When the descriptor's STAT_EN is set, the status port carries one beat per
RE, in RE order, with ``tlast`` on the allocation's last RE. An allocation
without status sends nothing on this port. Both ports are fed RE by RE from
the head of the reorder buffer, so a sink that holds one of them can hold
the other, and the two must not depend on each other to become ready.

====== ===== ===============================================================
bits   name  meaning
====== ===== ===============================================================
17:0   NODES nodes counted, first descent included
35:18  GRANT node limit of the last turn, after trimming and top-ups
              (unlimited: 2^18-1)
39:36  TAG   allocation tag
40     EXH   ended by the grant
41     CAPL  ended by the grant, and the grant equals the cap
42     CUT   ended at the finish-by time
43     ERAS  erased, never searched
44     ZDIAG a layer had a zero diagonal
45     NLIM  unlimited RE reached the node limit
46     DONE  tree exhausted
47     TAIL  budgeted RE that counted a node past its average budget
63:48  INDEX RE index within the allocation, from 0
95:64  HARD  hard decisions, bit 64+n for coded bit n of the RE in LLR
             stream order, zero past ``L Qm`` and for erased REs
96     ZAPR  soft RE that ran with zero a priori after an early
             ``tlast`` on the a priori stream
127:97       zero
====== ===== ===============================================================

An erased RE's beat carries ERAS, TAG and INDEX, and zero in every other
field.

The hard bits are the ML bits of the search, so they show the a posteriori
decision of a soft RE in both output modes.

TAIL is set when a budgeted RE counts more nodes than AVG, which means
that it searched in its tail (detection algorithm note, section on the
tail). It combines with every ending of a budgeted RE:

* DONE with TAIL: the tail exhausted the tree, so the hard decision is an
  ML point of the quantized inputs.
* EXH with TAIL: the grant ran out in the tail, because the pool could not
  top it up in time. With CAPL as well, the tail used the whole cap.
* CUT with TAIL: the finish-by time ended the tail.

TAIL is zero for unlimited and erased REs, with L = 1, and for a grant
trimmed below AVG. A top-up that is served while the last turn is in
flight does not count in GRANT, so an RE ended by the grant always has
NODES equal to GRANT.

Registers
---------

=========== ====== ==== =======================================================
name        offset type meaning
=========== ====== ==== =======================================================
ID          0x000  RO   0x48534401
CTRL        0x004  RW   bit 0 ENABLE (reset 0)
STATUS      0x008  RO   bit 0 BUSY, 12:8 queue entries held, 20:16 pending
                        descriptors, pushed and not yet started or skipped
                        by ingest
ERR         0x00C  W1C  sticky error bits, table below
ERR_EN      0x010  RW   interrupt enables, one per ERR bit (reset 0)
POOL_MAX    0x014  RW   11:0, 512 to 4,095, reset 1,024, written only when idle
POOL        0x018  RO   11:0 free nodes P, 27:16 lent nodes B
TAIL_COUNT  0x01C  RO   searched REs that counted more nodes than AVG
NODES_LO    0x020  RO   node total, bits 31:0
NODES_HI    0x024  RO   node total, bits 47:32
RE_COUNT    0x028  RO   REs sent, searched or erased
EXH_COUNT   0x02C  RO   searched REs ended by the grant
CAP_COUNT   0x030  RO   searched REs ended by a grant equal to the cap
CUT_COUNT   0x034  RO   searched REs cut at the finish-by time
ALLOC_COUNT 0x038  RO   allocations completed
ERR_COUNT   0x03C  RO   error events of every kind
DESC0       0x040  RW   8:0 FIRST_PRB, 24:16 NPRB
DESC1       0x044  RW   3:0 NSYM, 6:4 L, 11:8 QM, 15:12 GROUP, 17:16 ORDER,
                        20 UNLIMITED, 21 STAT_EN, 22 SOFT, 23 POST,
                        25:24 F, 27:26 FA, 30:28 RADIUS
DESC2       0x048  RW   9:0 AVG, 25:16 CAP
DESC3       0x04C  RW   6:0 CLIP, 15:8 ALLOC_NUM
PUSH        0x050  WO   any write pushes the staged descriptor
ZAPR_COUNT  0x054  RO   searched soft REs that ran with zero a priori
=========== ====== ==== =======================================================

STATUS.BUSY is set while at least one queue entry is held. DESC0 to DESC3
reset to 0 and read back only their defined fields. A write sets only the
defined fields of a register and ignores its other bits, so the range check
of POOL_MAX looks at bits 11:0 alone. CTRL.ENABLE at 0 holds
``s_axis_tready`` and ``s_axis_apr_tready`` low, also in the middle of an
allocation.

The RE counters count every RE that leaves on the LLR stream, with or
without status. TAIL_COUNT, EXH_COUNT, CAP_COUNT, CUT_COUNT and ZAPR_COUNT add
one for each RE whose status beat would carry TAIL, EXH, CAPL, CUT or ZAPR, and an RE
counts in every counter that applies (EXH_COUNT and CAP_COUNT both for
CAPL).

Counters wrap (the node total modulo 2^48, the others modulo 2^32) and are
cleared only by reset. ERR_COUNT adds one for every error event, and the
events of one cycle add up. A bad push on a full queue counts two. A flagged
beat that closes an allocation taking beats in order and skips k pending
descriptors counts 1 + k, and one that closes such an allocation and
matches no descriptor counts two. Ingest reports one event a cycle, so the
events of one such beat reach ERR_COUNT on successive edges while the input
is held, and a read between them sees part of the sum. ERR_COUNT changes on
the same clock edge as the ERR bits of its events. NODES_HI is the upper part of the total at
the time of the read of NODES_HI itself.

A push copies DESC0 to DESC3 into the queue. It is refused with ``pslverr``
and ERR.BADDESC when any check fails, and with ``pslverr`` and ERR.QFULL when
16 entries are held:

* 1 <= L <= 4, QM in {2, 4, 6, 8}, GROUP in {4, 6, 12};
* 1 <= NPRB, FIRST_PRB + NPRB <= 273, 1 <= NSYM <= 14;
* ``12 NPRB`` a multiple of GROUP;
* ORDER in {0 natural, 1 sorted, 2 minimum residual};
* L <= AVG <= CAP <= 512;
* 1 <= CLIP <= 127, F <= 3;
* POST only with SOFT.

SOFT selects soft input, POST the a posteriori output in place of the
extrinsic one, and FA gives the fraction bits of the a priori LLRs (0 to 3).

RADIUS takes every value 0 to 7: 0 none, 1 fixed clipping, and 2 to 7 the
adaptive sphere configurations and schedules of the detection algorithm note.

Software that has no reason to choose otherwise uses these settings, which
``sw/hsd_regs.h`` also gives. The registers themselves reset to 0.

====== ===== ==================================================================
field  value reason
====== ===== ==================================================================
ORDER  2     minimum-residual order, which fits the layer order to the
             received signal (first reference document, Section V)
RADIUS 4     one sphere per layer keeps at least one exact LLR per layer, and
             scheme 1 saves the most nodes, which a budgeted search needs
F      3     steps of 1/8 keep the LLR quantization far below the noise
CLIP   127   with F = 3 the LLRs span about +-16, past which a decoder gains
             nothing
AVG    64    the node rate that sixteen engines sustain at line rate
CAP    512   the largest cap, which the reorder buffer is sized for
====== ===== ==================================================================

A held queue entry is the allocation tag, the slot number 0 to 15. A push
takes tag n mod 16, where n counts the pushes accepted since reset before
it. An entry is held from its push until the allocation's last RE has left
egress. A write of POOL_MAX is refused with ``pslverr`` unless the block is
idle (no entry held and nothing in flight) and its value is in range.

Errors
------

===== ========= ========================================================
bit   name      set by
===== ========= ========================================================
0     BADDESC   a refused push with a bad field
1     QFULL     a push with 16 entries held
2     MISORDER  a dropped beat, an allocation closed by a flagged beat
                while taking beats in order, or a skipped descriptor, each
                one event
3     SHORT     ``tlast`` before a symbol's last beat
4     NOTLAST   a symbol's last beat without ``tlast``
5     NLIM      an unlimited RE reached the node limit
6     POOLWR    a refused write of POOL_MAX
7     AMISORDER a priori stream: a skipped or closed allocation, a
                flagged beat that matches no pending soft descriptor, a
                beat with the wrong index, and each beat dropped while no
                a priori allocation is open, each one event
8     ASHORT    a priori stream: ``tlast`` before an allocation's last beat
9     ANOTLAST  a priori stream: an allocation's last beat without
                ``tlast``
===== ========= ========================================================

``irq`` is high while ``ERR & ERR_EN`` is not zero.

Where requests meet
-------------------

* A set and a W1C clear of one sticky bit in one cycle: the set wins.
* A push and an allocation completion in one cycle: both take effect; the
  queue count read in that cycle shows the count before either.
* A completion, a dispatch and a top-up on the budget pool in one cycle:
  all apply, in that order.
* A top-up request and the completion of the same context: the context
  stops asking in the cycle of its completion, so the request is not
  served in or after that cycle, and the dispatcher can serve another
  engine's request in it.
* A top-up served while a context's last turn is in flight: the turn ends
  the search with the grant held at its start, GRANT shows that grant, and
  the completion returns the top-up to the pool with the rest of the lent
  part.
* Several REs that finish their search in one cycle, searched or erased:
  the LLR unit takes them oldest first, by sequence number, one every two
  cycles.
* A reorder write and an egress read on one bank in one cycle: the write
  goes ahead and the read is retried in the next cycle.
* A cap broadcast and a dispatch in one cycle: the dispatched RE takes the
  broadcast cap too.
* A push and a flagged beat in one cycle: the beat is compared with the
  descriptors pending before the push.
* A push on a full queue in the cycle of a completion: the push is refused
  with QFULL. A push is checked against the count that a read of STATUS in
  the same cycle returns, so the freed entry can be taken from the next
  cycle on.
* A write of POOL_MAX in the cycle the last held entry is freed: the write
  is refused with POOLWR. It is checked against the STATUS.BUSY that a read
  in the same cycle returns, so it can be taken from the first cycle in
  which BUSY reads 0.
* A read in the cycle in which a register, counter or ERR bit changes,
  wraps included: the read returns the value before the change. Reset is
  the only clear of the counters, and no access completes in reset, so a
  read never meets a clear.
* Several error events in one cycle, of one kind or of several (a dropped
  beat and a refused push, say): ERR_COUNT adds them all, and each ERR bit
  is set once.
* An error event and the assertion of ``rst_n``: reset wins, and an event
  of the cycles before it that has not yet reached ERR is lost with it.
  The first access after the block has left reset is checked and counted
  as usual.
* A received vector and the a priori beat that completes the same RE in
  one cycle: the RE's arrival time is that cycle.
* A flagged a priori beat and a push in one cycle: the beat is compared
  with the soft descriptors pending before the push.
* An allocation skipped or closed on the input stream while its a priori
  bytes are still coming: the a priori stream takes them by the rules of
  its own section, and the REs leave erased.
* An allocation skipped or closed on the a priori stream while its received
  vectors are still coming: the input stream takes them as usual, and the
  REs leave erased.
* The a priori stream's error events and the input stream's in one cycle:
  ERR_COUNT adds them all. A flagged a priori beat that closes an
  allocation and skips k descriptors is 1 + k events, reported one a cycle
  as on the input stream.
* A write of CTRL and an input beat in the same cycle: the new ENABLE
  takes effect from the next cycle. A beat transferred on either input
  stream in the cycle of the write is taken and checked under the old
  setting, and its error events
  count, and with ENABLE set to 1 the first beat can be taken in the next
  cycle.

Reset
-----

While ``rst_n`` is low, and until the block has left reset,
``s_axis_tready``, ``s_axis_apr_tready``, ``pready`` and both output
``tvalid`` are low, so no port accepts or offers a transfer. The block leaves reset at the third rising
clock edge after ``rst_n`` rises (two synchronizer stages and one cycle in
allocation control), so an APB access started right after reset sees wait
states until then. Reset empties the descriptor queue, discards
every RE in flight, clears the counters and error bits and restores every
register to its reset value. After reset ingest drops beats until a flagged
first beat that matches a new descriptor. It drops a priori beats likewise until a flagged
beat that matches a new soft descriptor.
