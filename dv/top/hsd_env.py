import logging
import math
import os
import random
from collections import namedtuple
from dataclasses import dataclass, field, replace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, FallingEdge, Lock, RisingEdge, Timer, with_timeout

import hsd_model as model

# CONSTANTS
CLK_PS = 2604
NODE_LIMIT = (1 << 18) - 1
ROB_SLOTS = 512
QUEUE_DEPTH = 16
ID_VALUE = 0x48534401
POOL_MAX_RESET = 1024
NORM = {2: 2, 4: 10, 6: 42, 8: 170}
ZERO_PILOT = ((0, 0),) * 4

# Settings that software uses unless it has a reason not to
RECOMMENDED = dict(order=2, radius=4, frac=3, clip=127, avg=64, cap=512)

# REGISTERS
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_ERR = 0x00C
REG_ERR_EN = 0x010
REG_POOL_MAX = 0x014
REG_POOL = 0x018
REG_TAIL_COUNT = 0x01C
REG_NODES_LO = 0x020
REG_NODES_HI = 0x024
REG_RE_COUNT = 0x028
REG_EXH_COUNT = 0x02C
REG_CAP_COUNT = 0x030
REG_CUT_COUNT = 0x034
REG_ALLOC_COUNT = 0x038
REG_ERR_COUNT = 0x03C
REG_DESC0 = 0x040
REG_DESC1 = 0x044
REG_DESC2 = 0x048
REG_DESC3 = 0x04C
REG_PUSH = 0x050
REG_ZAPR_COUNT = 0x054

# ERROR BITS
ERR_BADDESC = 1 << 0
ERR_QFULL = 1 << 1
ERR_MISORDER = 1 << 2
ERR_SHORT = 1 << 3
ERR_NOTLAST = 1 << 4
ERR_NLIM = 1 << 5
ERR_POOLWR = 1 << 6
ERR_AMISORDER = 1 << 7
ERR_ASHORT = 1 << 8
ERR_ANOTLAST = 1 << 9

KIND_RX = 4
APR_FLAG = 1 << 8
APR_MI = 0.5  # mutual information of the a priori LLRs unless a test sets its own


def full_size():
    return os.environ.get("HSD_FULL", "0") == "1"


def env_int(name, reduced, full):
    if name in os.environ:
        return int(os.environ[name])
    return full if full_size() else reduced


def now():
    return int(get_sim_time(unit="ps")) // CLK_PS


# DESCRIPTOR
@dataclass
class Desc:
    nprb: int = 1
    first_prb: int = 0
    nsym: int = 1
    layers: int = 4
    qm: int = 4
    group: int = 4
    order: int = 0
    radius: int = 1
    unlimited: bool = False
    stat_en: bool = True
    frac: int = 2
    avg: int = 64
    cap: int = 512
    clip: int = 127
    alloc_num: int = 0
    soft: bool = False
    post: bool = False
    apr_frac: int = 0

    def words(self):
        desc1 = (self.nsym | self.layers << 4 | self.qm << 8 | self.group << 12 | self.order << 16
                 | self.radius << 28 | int(self.unlimited) << 20 | int(self.stat_en) << 21 | self.frac << 24
                 | int(self.soft) << 22 | int(self.post) << 23 | self.apr_frac << 26)
        return [self.first_prb | self.nprb << 16, desc1, self.avg | self.cap << 16, self.clip | self.alloc_num << 8]

    @property
    def re_per_sym(self):
        return 12 * self.nprb

    @property
    def num_re(self):
        return 12 * self.nprb * self.nsym

    @property
    def re_bytes(self):
        return self.layers * self.qm

    @property
    def apr_bytes(self):
        return self.num_re * self.re_bytes if self.soft else 0

    def config(self):
        fields = dict(layers=self.layers, qm=self.qm, order_mode=self.order, radius_mode=self.radius,
                      frac=self.frac, clip=self.clip, avg=None if self.unlimited else self.avg)
        if self.soft:
            fields.update(soft=True, post=self.post, apr_frac=self.apr_frac)
        return model.Config(**fields)

    def group_base(self, index):
        return index - index % self.group


def detect(desc, used, pilot, node_limit=None, la=None, descent="lookahead"):
    """Model detection of one RE, with QR of its group under the descriptor's order. A soft RE takes its a priori
    bytes in output order, all zero for ZAPR, and its first descent above the leaf is the slice descent or, with
    descent "lookahead", the path of the look-ahead unit."""
    H, y, nv = used
    qr = model.qr_group(H, desc.layers, desc.order, qm=desc.qm, pilot=pilot)
    if desc.soft and descent == "lookahead":
        return lookahead_detect()(H, y, nv, desc.config(), node_limit=node_limit, qr=qr, la=list(la))
    if desc.soft:
        return model.detect(H, y, nv, desc.config(), node_limit=node_limit, qr=qr, la=list(la))
    return model.detect(H, y, nv, desc.config(), node_limit=node_limit, qr=qr)


def lookahead_detect():
    import soft_model
    function = getattr(soft_model, "detect_lookahead", None)
    assert function is not None, "the model has no look-ahead descent (soft_model.detect_lookahead)"
    return function


# STIMULUS
@dataclass
class Re:
    H: tuple
    y: tuple
    nv: int
    bits: list  # transmitted bits in output order
    sym: int
    group: int


@dataclass
class Beat:
    data: int
    user: int
    last: int
    re: int = -1  # RE index of a received-vector beat


@dataclass
class Alloc:
    desc: Desc
    res: list
    beats: list = field(default_factory=list)
    tag: int = -1
    rx_cycle: dict = field(default_factory=dict)
    beat_cycles: list = field(default_factory=list)
    first_cycle: int = -1
    erased: set = field(default_factory=set)
    used: list = None  # per RE the (H, y, nv) that ingest takes, None when erased
    snr_db: float = None
    la: list = None  # per RE the a priori bytes in output order, as the decoder sends them
    apr_beats: list = field(default_factory=list)
    apr_beat_cycles: list = field(default_factory=list)
    apr_state: list = None  # per RE "in", "zapr" or "erased" on the a priori stream, None while unsettled
    apr_settle: list = None  # per RE the cycle of the a priori beat that settled it
    apr_taken: list = None  # per RE the a priori bytes that the block took, zero for ZAPR

    def pilot(self, index):
        """The received vector that ingest took first in the RE's group, or zero when it took none."""
        first = self.used[self.desc.group_base(index)]
        return ZERO_PILOT if first is None else first[1]

    def clone(self, **changes):
        """The same REs under a descriptor with other settings (not layers, modulation or sizes)."""
        desc = replace(self.desc, **changes)
        res = [replace(re_rec) for re_rec in self.res]
        alloc = Alloc(desc=desc, res=res, snr_db=self.snr_db)
        alloc.beats = stream_beats(desc, res)
        alloc.used = [(r.H, r.y, r.nv) for r in res]
        if desc.soft:
            alloc.la = [list(values) for values in self.la] if self.la is not None else \
                [[0] * desc.re_bytes for _ in res]
            alloc.apr_beats = apr_stream_beats(desc, alloc.la)
        return alloc

    def settled(self, index):
        """Cycle from which RE index has both inputs, or None when unknown."""
        if index not in self.rx_cycle:
            return None
        if not self.desc.soft:
            return self.rx_cycle[index]
        if self.apr_settle is None or self.apr_settle[index] is None:
            return None
        return max(self.rx_cycle[index], self.apr_settle[index])


def pack_ants(values):
    word = 0
    for antenna, (re_part, im_part) in enumerate(values):
        word |= ((re_part & 0xFFFF) | (im_part & 0xFFFF) << 16) << (32 * antenna)
    return word


def unpack_ants(word):
    out = []
    for antenna in range(4):
        lane = word >> (32 * antenna)
        parts = []
        for shift in (0, 16):
            value = (lane >> shift) & 0xFFFF
            parts.append(value - 0x10000 if value & 0x8000 else value)
        out.append(tuple(parts))
    return tuple(out)


def encode_nv(sigma2):
    value = max(1, int(round(sigma2)))
    exponent = 0
    while (value + ((1 << exponent) >> 1)) >> exponent > 4095:
        exponent += 1
    if exponent > 15:
        return 0xFFFF
    return exponent << 12 | ((value + ((1 << exponent) >> 1)) >> exponent)


def decode_nv(nv):
    return max(1, nv & 0xFFF) * (1 << (nv >> 12))


def sat16(value):
    return max(-32768, min(32767, int(value)))


def random_bits(rng, count):
    return [rng.randrange(2) for _ in range(count)]


class Source:
    """Channel estimator model: Rayleigh channels per group with the lattice normalization in H."""

    RMS_TARGET = 32768 / 6  # per part of y

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.nprng = np.random.default_rng(seed)

    def scale(self, desc, snr_db):
        noise = 10 ** (-snr_db / 10)
        return self.RMS_TARGET / math.sqrt((desc.layers + noise) / 2), noise

    def channel(self, desc, scale):
        cn = (self.nprng.standard_normal((4, desc.layers)) + 1j * self.nprng.standard_normal((4, desc.layers)))
        cn *= scale / math.sqrt(2 * NORM[desc.qm])
        return tuple(tuple((sat16(round(cn[a, l].real)), sat16(round(cn[a, l].imag))) for l in range(desc.layers))
                     for a in range(4))

    def make(self, desc, snr_db=20.0, channel_fn=None, re_fn=None, mi=APR_MI):
        """Builds an allocation. channel_fn(sym, group, H) and re_fn(index, Re) may replace the random values. A
        soft allocation gets a priori LLRs of the given mutual information from the model's generator."""
        scale, noise = self.scale(desc, snr_db)
        sigma2 = scale * scale * noise
        nv = encode_nv(sigma2)
        groups = desc.re_per_sym // desc.group
        res = []
        for sym in range(desc.nsym):
            for group in range(groups):
                H = self.channel(desc, scale)
                if channel_fn is not None:
                    H = channel_fn(sym, group, H)
                for _ in range(desc.group):
                    bits = random_bits(self.rng, desc.layers * desc.qm)
                    amps = [model.amp_of_bits(desc.qm, bits[l * desc.qm:(l + 1) * desc.qm])
                            for l in range(desc.layers)]
                    noise_std = math.sqrt(sigma2 / 2)
                    y = []
                    for a in range(4):
                        acc_re = sum(H[a][l][0] * amps[l][0] - H[a][l][1] * amps[l][1] for l in range(desc.layers))
                        acc_im = sum(H[a][l][0] * amps[l][1] + H[a][l][1] * amps[l][0] for l in range(desc.layers))
                        y.append((sat16(acc_re + round(self.nprng.normal(0, noise_std))),
                                  sat16(acc_im + round(self.nprng.normal(0, noise_std)))))
                    re_rec = Re(H=H, y=tuple(y), nv=nv, bits=bits, sym=sym, group=group)
                    if re_fn is not None:
                        re_rec = re_fn(len(res), re_rec)
                    res.append(re_rec)
        alloc = Alloc(desc=desc, res=res, snr_db=snr_db)
        alloc.beats = stream_beats(desc, res)
        alloc.used = [(r.H, r.y, r.nv) for r in res]
        if desc.soft:
            alloc.la = [self.apriori(desc, r.bits, mi) for r in res]
            alloc.apr_beats = apr_stream_beats(desc, alloc.la)
        return alloc

    def apriori(self, desc, bits, mi):
        import soft_model
        return [int(value) for value in soft_model.apriori_llrs(self.nprng, bits, mi, desc.apr_frac)]


    def renoise(self, desc, re_rec, snr_db):
        """Draws the RE again at another SNR on the same channel and bits."""
        scale, _ = self.scale(desc, 20.0)
        sigma2 = scale * scale * 10 ** (-snr_db / 10)
        amps = [model.amp_of_bits(desc.qm, re_rec.bits[l * desc.qm:(l + 1) * desc.qm]) for l in range(desc.layers)]
        H = re_rec.H
        noise_std = math.sqrt(sigma2 / 2)
        y = []
        for a in range(4):
            acc_re = sum(H[a][l][0] * amps[l][0] - H[a][l][1] * amps[l][1] for l in range(desc.layers))
            acc_im = sum(H[a][l][0] * amps[l][1] + H[a][l][1] * amps[l][0] for l in range(desc.layers))
            y.append((sat16(acc_re + round(self.nprng.normal(0, noise_std))),
                      sat16(acc_im + round(self.nprng.normal(0, noise_std)))))
        re_rec.y = tuple(y)
        re_rec.nv = encode_nv(sigma2)
        return re_rec

    def scramble(self, re_rec):
        """Replaces the received vector by large random values, which makes the RE use its whole grant."""
        re_rec.y = tuple((self.rng.randint(-20000, 20000), self.rng.randint(-20000, 20000)) for _ in range(4))
        return re_rec


def zero_y(index, re_rec):
    re_rec.y = tuple((0, 0) for _ in range(4))
    return re_rec


def twin_columns(sym, group, H):
    return tuple((row[0], row[0]) + tuple(row[2:]) for row in H)


def stream_beats(desc, res):
    beats = []
    per_sym = desc.re_per_sym
    groups = per_sym // desc.group
    for sym in range(desc.nsym):
        for group in range(groups):
            base = sym * per_sym + group * desc.group
            H = res[base].H
            for layer in range(desc.layers):
                user = layer | sym << 3
                if sym == 0 and group == 0 and layer == 0:
                    user |= 1 << 7 | desc.alloc_num << 8
                beats.append(Beat(pack_ants([H[a][layer] for a in range(4)]), user, 0))
            for j in range(desc.group):
                re_rec = res[base + j]
                user = KIND_RX | sym << 3 | re_rec.nv << 8
                beats.append(Beat(pack_ants(re_rec.y), user, 0, re=base + j))
        beats[-1].last = 1
    return beats


# A PRIORI STREAM
@dataclass
class AprBeat:
    data: int
    user: int
    last: int
    completes: tuple = ()  # REs whose last byte this beat carries
    carries: tuple = ()  # REs with at least one byte in this beat


def apr_stream_beats(desc, la):
    """A priori beats of one allocation: bytes in LLR-stream order, densely packed, flag and number on the first
    beat, the beat index modulo 256 on the others and tlast on the last."""
    nbytes = desc.re_bytes
    flat = [value for values in la for value in values]
    beats = []
    for start in range(0, len(flat), 16):
        chunk = flat[start:start + 16]
        data = 0
        for position, value in enumerate(chunk):
            data |= (value & 0xFF) << (8 * position)
        end = start + len(chunk)
        completes = tuple(index for index in range(start // nbytes, end // nbytes + 1)
                          if start <= (index + 1) * nbytes - 1 < end)
        carries = tuple(range(start // nbytes, (end - 1) // nbytes + 1))
        user = APR_FLAG | desc.alloc_num if start == 0 else (start // 16) % 256
        beats.append(AprBeat(data, user, 0, completes, carries))
    beats[-1].last = 1
    return beats


@dataclass
class AprView:
    state: list  # per descriptor, per RE "in", "zapr", "erased", or None while unsettled; None for hard ones
    settle: list  # per descriptor, per RE the position of the beat that settled it
    started: list
    taken: list = None  # per descriptor the a priori bytes taken, in stream order
    amisorder: int = 0
    ashort: int = 0
    anotlast: int = 0

    @property
    def events(self):
        return self.amisorder + self.ashort + self.anotlast

    def la(self, index, re_index, nbytes):
        """A priori bytes of one RE as the block takes them, zero for ZAPR."""
        if self.state[index][re_index] != "in":
            return [0] * nbytes
        return self.taken[index][re_index * nbytes:(re_index + 1) * nbytes]


def apr_view(descs, beats):
    """Replays the a priori stream rules on the beats taken, with every descriptor pending from the start. Hard
    descriptors are never pending on this stream. A beat without the flag is dropped as an AMISORDER event while
    no allocation is open, and a wrong beat index ends the open allocation like an early tlast but with an
    AMISORDER event."""
    view = AprView([[None] * d.num_re if d.soft else None for d in descs],
                   [[None] * d.num_re if d.soft else None for d in descs], [False] * len(descs),
                   [[] for _ in descs])
    pending = [index for index, desc in enumerate(descs) if desc.soft]
    nxt = 0
    cur = None
    taken = 0
    beat_index = 0  # of the next beat of the open allocation

    def settle(index, state, position, only_open=True):
        for re_index in range(descs[index].num_re):
            if view.state[index][re_index] is None or not only_open:
                view.state[index][re_index] = state
                view.settle[index][re_index] = position

    for position, beat in enumerate(beats):
        flag = (beat.user >> 8) & 1
        number = beat.user & 0xFF

        # Flagged beat: close, start or skip
        if flag:
            if cur is not None:
                view.amisorder += 1
                settle(cur, "erased", position)
                cur = None
            match = next((k for k in range(nxt, len(pending)) if descs[pending[k]].alloc_num == number), None)
            if match is None:
                view.amisorder += 1
                continue
            for k in range(nxt, match):
                view.amisorder += 1
                settle(pending[k], "erased", position)
            cur = pending[match]
            nxt = match + 1
            view.started[cur] = True
            taken = 0
            beat_index = 0
        elif cur is None:
            view.amisorder += 1
            continue
        elif beat.user & 0xFF != beat_index % 256:
            view.amisorder += 1
            settle(cur, "zapr", position)
            cur = None
            continue
        beat_index += 1

        # Bytes of the open allocation
        desc = descs[cur]
        nbytes = desc.re_bytes
        total = desc.num_re * nbytes
        end = min(total, taken + 16)
        for position_in_beat in range(end - taken):
            value = (beat.data >> (8 * position_in_beat)) & 0xFF
            view.taken[cur].append(value - 256 if value & 0x80 else value)
        for re_index in range(taken // nbytes, desc.num_re):
            if taken <= (re_index + 1) * nbytes - 1 < end:
                view.state[cur][re_index] = "in"
                view.settle[cur][re_index] = position
        taken = end
        if beat.last and taken < total:
            view.ashort += 1
            settle(cur, "zapr", position)
            cur = None
        elif taken == total:
            view.anotlast += not beat.last
            cur = None
    return view


@dataclass
class View:
    used: list  # per descriptor, per RE the (H, y, nv) that ingest takes, or None when erased
    started: list
    skipped: list
    dropped: int = 0
    short: int = 0
    notlast: int = 0
    closed: int = 0  # allocations ended by a flagged beat
    closed_running: int = 0  # of those, closed while taking beats in order, each a MISORDER event
    positions: list = None  # per descriptor, per RE the position of the beat that ingest took, or None

    @property
    def misorder_events(self):
        return self.dropped + sum(self.skipped) + self.closed_running


def ingest_view(descs, beats):
    """Replays the ingest rules on a beat sequence, with every descriptor pending from the start."""
    view = View([[None] * d.num_re for d in descs], [False] * len(descs), [False] * len(descs),
                positions=[[None] * d.num_re for d in descs])
    nxt = 0
    cur = None
    state = "seek"
    pos = None

    def expected(desc, pos):
        sym, group, step = pos
        return (step if step < desc.layers else KIND_RX), sym

    def symbol_end(desc, pos):
        sym, group, step = pos
        return group == desc.re_per_sym // desc.group - 1 and step == desc.layers + desc.group - 1

    def advance(desc, pos):
        sym, group, step = pos
        step += 1
        if step == desc.layers + desc.group:
            step, group = 0, group + 1
            if group == desc.re_per_sym // desc.group:
                group, sym = 0, sym + 1
                if sym == desc.nsym:
                    return None
        return (sym, group, step)

    columns = {}
    for position, beat in enumerate(beats):
        kind = beat.user & 7
        sym = (beat.user >> 3) & 15
        flag = (beat.user >> 7) & 1
        number = (beat.user >> 8) & 0xFF

        # Flagged beat: close, start or skip
        if flag:
            if cur is not None:
                view.closed += 1
                view.closed_running += state == "run"
            cur = None
            match = None
            if kind == 0 and sym == 0:
                match = next((index for index in range(nxt, len(descs)) if descs[index].alloc_num == number), None)
            if match is None:
                state = "seek"
                view.dropped += 1
                continue
            for index in range(nxt, match):
                view.skipped[index] = True
            cur = match
            nxt = match + 1
            view.started[cur] = True
            state = "run"
            pos = (0, 0, 0)
            columns = {}
        elif state == "seek":
            view.dropped += 1
            continue
        desc = descs[cur]

        # Dropping until column 0 of a later symbol
        if state == "resync":
            if kind == 0 and pos[0] < sym < desc.nsym:
                pos = (sym, 0, 0)
                columns = {}
                state = "run"
            else:
                view.dropped += 1
                continue
        want_kind, want_sym = expected(desc, pos)
        if kind != want_kind or sym != want_sym:
            view.dropped += 1
            state = "resync"
            continue

        # Accepted beat
        s, g, step = pos
        if step < desc.layers:
            columns[step] = unpack_ants(beat.data)
        else:
            index = s * desc.re_per_sym + g * desc.group + step - desc.layers
            H = tuple(tuple(columns[l][a] for l in range(desc.layers)) for a in range(4))
            view.used[cur][index] = (H, unpack_ants(beat.data), (beat.user >> 8) & 0xFFFF)
            view.positions[cur][index] = position

        # tlast checks
        if beat.last and not symbol_end(desc, pos):
            view.short += 1
            pos = (s + 1, 0, 0) if s + 1 < desc.nsym else None
            columns = {}
        else:
            if not beat.last and symbol_end(desc, pos):
                view.notlast += 1
            pos = advance(desc, pos)
        if pos is None:
            state = "seek"
            cur = None
    return view


# APB
class Apb:
    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.lock = Lock()
        self.wait_limit = 64
        self.waits = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def _access(self, addr, write, data=0, first_edge=True):
        (rdata, error, *_), = await self.burst([(addr, write, data)], first_edge)
        return rdata, error

    async def burst(self, transfers, first_edge=True):
        """Transfers of (address, write, data), back to back: psel stays high from each access phase into the
        next setup phase. Without first_edge the first setup phase starts at once. Returns for each the read
        data, pslverr, wait states, completion edge and irq in the cycle that completed it."""
        async with self.lock:
            dut = self.dut
            if first_edge:
                await RisingEdge(dut.clk)
            results = [await self._transfer(*transfer) for transfer in transfers]
            dut.psel.value = 0
            dut.penable.value = 0
            return results

    async def _transfer(self, addr, write, data):
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.paddr.value = addr
        dut.pwrite.value = int(write)
        dut.pwdata.value = data & 0xFFFFFFFF
        dut.pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        waits = 0
        while True:
            await FallingEdge(dut.clk)
            ready = int(dut.pready.value)
            rdata = int(dut.prdata.value) if not write and ready else 0
            error = int(dut.pslverr.value) if ready else 0
            irq = int(dut.irq.value)
            await RisingEdge(dut.clk)
            if ready:
                self.last_edge = now()
                break
            waits += 1
            assert waits < self.wait_limit, f"APB access to 0x{addr:03x} never completed"
        self.waits += waits
        self.last_waits = waits
        return rdata, error, waits, self.last_edge, irq

    async def write(self, addr, data, expect_error=False):
        _, error = await self._access(addr, True, data)
        assert error == int(expect_error), \
            f"write 0x{data:08x} to 0x{addr:03x}: pslverr {error}, expected {int(expect_error)}"
        return error

    async def read(self, addr):
        data, error = await self._access(addr, False)
        assert error == 0, f"read of 0x{addr:03x} raised pslverr"
        return data


# INPUT STREAM
class Driver:
    def __init__(self, dut, env, seed):
        self.dut = dut
        self.env = env
        self.rng = random.Random(seed)
        self.p_gap = 0.0
        self.lock = Lock()
        self.accepted = 0
        self.abort = False
        self.busy = False
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tlast.value = 0

    async def send(self, beats, alloc=None, pause_after=None):
        """Sends beats in order. pause_after maps a beat position to a number of idle cycles after it."""
        dut = self.dut
        async with self.lock:
            self.busy = True
            try:
                return await self._send(beats, alloc, pause_after)
            finally:
                self.busy = False

    async def _send(self, beats, alloc, pause_after):
        dut = self.dut
        for position, beat in enumerate(beats):
            while self.p_gap and self.rng.random() < self.p_gap:
                dut.s_axis_tvalid.value = 0
                await RisingEdge(dut.clk)
            dut.s_axis_tvalid.value = 1
            dut.s_axis_tdata.value = beat.data
            dut.s_axis_tuser.value = beat.user
            dut.s_axis_tlast.value = beat.last
            while True:
                await RisingEdge(dut.clk)
                if self.abort:
                    dut.s_axis_tvalid.value = 0
                    self.abort = False
                    return False
                if int(dut.s_axis_tready.value):
                    break
            cycle = now()
            self.accepted += 1
            if alloc is not None:
                alloc.beat_cycles.append(cycle)
                if position == 0:
                    alloc.first_cycle = cycle
                if beat.re >= 0:
                    alloc.rx_cycle[beat.re] = cycle
            dut.s_axis_tvalid.value = 0
            if pause_after and position in pause_after:
                await ClockCycles(dut.clk, pause_after[position])
        dut.s_axis_tvalid.value = 0
        return True


class AprDriver:
    """LDPC decoder model on s_axis_apr, with its own gaps and pauses."""

    def __init__(self, dut, env, seed):
        self.dut = dut
        self.env = env
        self.rng = random.Random(seed)
        self.p_gap = 0.0
        self.lock = Lock()
        self.accepted = 0
        self.abort = False
        self.busy = False
        dut.s_axis_apr_tvalid.value = 0
        dut.s_axis_apr_tdata.value = 0
        dut.s_axis_apr_tuser.value = 0
        dut.s_axis_apr_tlast.value = 0

    async def send(self, beats, alloc=None, pause_after=None, before_beat=None):
        """Sends beats in order. pause_after maps a beat position to idle cycles after it, and before_beat(position)
        is awaited before each beat is offered."""
        async with self.lock:
            self.busy = True
            try:
                return await self._send(beats, alloc, pause_after, before_beat)
            finally:
                self.busy = False

    async def _send(self, beats, alloc, pause_after, before_beat):
        dut = self.dut
        for position, beat in enumerate(beats):
            if before_beat is not None:
                await before_beat(position)
            while self.p_gap and self.rng.random() < self.p_gap:
                dut.s_axis_apr_tvalid.value = 0
                await RisingEdge(dut.clk)
            dut.s_axis_apr_tvalid.value = 1
            dut.s_axis_apr_tdata.value = beat.data
            dut.s_axis_apr_tuser.value = beat.user
            dut.s_axis_apr_tlast.value = beat.last
            while True:
                await RisingEdge(dut.clk)
                if self.abort:
                    dut.s_axis_apr_tvalid.value = 0
                    self.abort = False
                    return False
                if int(dut.s_axis_apr_tready.value):
                    break
            cycle = now()
            self.accepted += 1
            self.env.sb.apr_log.append((beat, cycle))
            if alloc is not None:
                alloc.apr_beat_cycles.append(cycle)
            dut.s_axis_apr_tvalid.value = 0
            if pause_after and position in pause_after:
                await ClockCycles(dut.clk, pause_after[position])
        dut.s_axis_apr_tvalid.value = 0
        return True


# OUTPUT STREAMS
class Sink:
    """Takes one AXI4-Stream output, drives its tready and checks that a pending beat holds still."""

    def __init__(self, dut, env, prefix, seed, has_keep):
        self.dut = dut
        self.env = env
        self.prefix = prefix
        self.rng = random.Random(seed)
        self.has_keep = has_keep
        self.valid = getattr(dut, prefix + "_tvalid")
        self.ready = getattr(dut, prefix + "_tready")
        self.data = getattr(dut, prefix + "_tdata")
        self.last = getattr(dut, prefix + "_tlast")
        self.keep = getattr(dut, prefix + "_tkeep") if has_keep else None
        self.user = getattr(dut, prefix + "_tuser", None) if has_keep else None
        self.p_ready = 1.0
        self.hold = False
        self.hold_last = False  # ready only for a seen beat without tlast
        self.beats = []
        self.pending = None
        self.listeners = []
        self.ready.value = 1
        self.errors = []

    def set_ready(self, p_ready=1.0, hold=False):
        self.p_ready = p_ready
        self.hold = hold
        if hold:
            # Also while the loop sleeps waiting for tvalid
            self.ready.value = 0

    def flush(self):
        self.pending = None

    def error(self, text):
        text = f"{self.prefix}: {text} at cycle {now()}"
        self.errors.append(text)
        self.env.log.error(text)

    async def run(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            if self.env.reset_seen and not self.env.in_reset:
                valid = int(self.valid.value)
                if not valid and self.pending is None:
                    # Nothing offered: sleep until tvalid rises, which it does after a clock edge
                    await RisingEdge(self.valid)
                    continue
                if valid:
                    beat = (int(self.data.value), int(self.keep.value) if self.keep is not None else 0,
                            int(self.last.value), int(self.user.value) if self.user is not None else 0)
                    if self.pending is not None and self.pending != beat:
                        self.error("beat changed while waiting for tready")
                    # The driven value, which set_ready may have changed since the last edge
                    if int(self.ready.value):
                        self.pending = None
                        self.beats.append((now(), *beat))
                        for listener in self.listeners:
                            listener(now(), *beat)
                    else:
                        self.pending = beat
                elif self.pending is not None:
                    self.error("tvalid dropped without a transfer")
                    self.pending = None
            if self.hold_last:
                ready = int(self.pending is not None and not self.pending[2])
            else:
                ready = 0 if self.hold else int(self.p_ready >= 1.0 or self.rng.random() < self.p_ready)
            self.ready.value = ready


# SCOREBOARD
Record = namedtuple("Record", "alloc index llr stat det limit latency")


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.expected = []  # allocations in push order
        self.llr_done = 0
        self.stat_done = 0
        self.llr_bytes = []
        self.llr_cycles = []
        self.llr_user = set()
        self.stat_beats = []
        self.errors = []
        self.next_tag = 0
        self.checked_res = 0
        self.latency_max = 0
        self.latency_checked = 0
        self.check_latency = True
        self.check_pool_rules = False  # GRANT against the top-up rules of the tail
        self.ready_since = 0  # sinks ready from this cycle on; REs that arrived earlier saw a stall
        self.latency_stalled = 0
        self.latency_unknown = 0  # budgeted REs searched with no arrival cycle, so no latency could be taken
        self.cache = {}
        # Sums over the status stream, plus the model's node counts of unlimited REs without status
        self.counts = {"res": 0, "nodes": 0, "exh": 0, "cap": 0, "cut": 0, "tail": 0, "allocs": 0, "unknown": 0,
                       "overdraw": 0, "net": 0, "zapr": 0}
        self.records = []
        self.checked = False
        self.apr_log = []  # a priori beats taken since the last reset, with their cycles
        self.epoch = 0  # resets seen
        self.epoch_start = 0  # first allocation pushed since the last reset
        self.apr_ahead = 0
        self.descent = "lookahead"  # first descent of a soft RE in the model, "slice" or "lookahead"

    def expect(self, alloc):
        alloc.epoch = self.epoch
        alloc.tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % QUEUE_DEPTH
        self.expected.append(alloc)

    def error(self, text):
        self.errors.append(text)
        self.env.log.error(text)

    def pending_llr(self):
        return self.expected[self.llr_done:]

    def idle(self):
        stat_left = [a for a in self.expected[self.stat_done:] if a.desc.stat_en]
        return self.llr_done == len(self.expected) and not stat_left

    def on_llr(self, cycle, data, keep, last, user):
        if self.llr_done >= len(self.expected):
            self.error(f"LLR beat at cycle {cycle} with no allocation expected")
            return
        alloc = self.expected[self.llr_done]
        count = bin(keep).count("1")
        if keep != (1 << count) - 1 or count == 0:
            self.error(f"tkeep 0x{keep:04x} is not contiguous from byte 0")
        if user != alloc.tag:
            self.error(f"LLR tuser {user} in allocation with tag {alloc.tag}")
        re_bytes = alloc.desc.re_bytes
        if count < 16 and not last and (len(self.llr_bytes) + count) % re_bytes:
            self.error(f"partial LLR beat ends inside an RE at byte {len(self.llr_bytes) + count}")
        for index in range(count):
            value = (data >> (8 * index)) & 0xFF
            self.llr_bytes.append(value - 256 if value & 0x80 else value)
            self.llr_cycles.append(cycle)
        total = alloc.desc.num_re * re_bytes
        if len(self.llr_bytes) > total:
            self.error(f"allocation {alloc.tag}: {len(self.llr_bytes)} LLR bytes without tlast, {total} expected")
        if last:
            if len(self.llr_bytes) != total:
                self.error(f"allocation {alloc.tag}: tlast after {len(self.llr_bytes)} bytes, {total} expected")
            alloc.llr = list(self.llr_bytes)
            alloc.llr_cycles = list(self.llr_cycles)
            self.llr_bytes = []
            self.llr_cycles = []
            self.llr_done += 1

    def on_stat(self, cycle, data, keep, last, user):
        while self.stat_done < len(self.expected) and not self.expected[self.stat_done].desc.stat_en:
            self.stat_done += 1
        if self.stat_done >= len(self.expected):
            self.error(f"status beat at cycle {cycle} with no allocation expected")
            return
        alloc = self.expected[self.stat_done]
        self.stat_beats.append(decode_status(data))
        if len(self.stat_beats) == alloc.desc.num_re and not last:
            self.error(f"allocation {alloc.tag}: status tlast missing on the last RE")
        if last:
            if len(self.stat_beats) != alloc.desc.num_re:
                self.error(f"allocation {alloc.tag}: status tlast after {len(self.stat_beats)} beats, "
                           f"{alloc.desc.num_re} expected")
            alloc.stat = list(self.stat_beats)
            self.stat_beats = []
            self.stat_done += 1

    def apr_view(self):
        """The a priori stream as the block has taken it since the last reset."""
        return apr_view([alloc.desc for alloc in self.expected[self.epoch_start:]],
                        [beat for beat, _ in self.apr_log])

    def settle_apr(self):
        """Gives every soft allocation since the last reset the state, cycle and bytes of each RE's a priori
        input."""
        allocs = self.expected[self.epoch_start:]
        view = self.apr_view()
        for number, alloc in enumerate(allocs):
            desc = alloc.desc
            if not desc.soft:
                continue
            alloc.apr_state = view.state[number]
            alloc.apr_settle = [None if position is None else self.apr_log[position][1]
                                for position in view.settle[number]]
            alloc.apr_taken = [view.la(number, index, desc.re_bytes) for index in range(desc.num_re)]
        return view

    def discard_in_flight(self):
        """Reset drops every allocation that has not left whole."""
        self.settle_apr()
        self.apr_log = []
        self.epoch += 1
        self.expected = self.expected[:self.llr_done]
        self.epoch_start = len(self.expected)
        self.stat_done = min(self.stat_done, self.llr_done)
        self.llr_bytes, self.llr_cycles, self.stat_beats = [], [], []
        self.next_tag = 0

    def run_model(self, desc, used, node_limit, pilot=ZERO_PILOT, la=None):
        if desc.order != model.ORDER_MIN_RESIDUAL:
            pilot = ZERO_PILOT
        soft = (desc.post, desc.apr_frac, tuple(la)) if desc.soft else None
        key = (used, pilot, desc.layers, desc.qm, desc.order, desc.radius, desc.frac, desc.clip,
               None if desc.unlimited else desc.avg, node_limit, soft, self.descent)
        if key not in self.cache:
            self.cache[key] = detect(desc, used, pilot, node_limit, la, self.descent)
        return self.cache[key]

    def check_alloc(self, alloc):
        desc = alloc.desc
        if not hasattr(alloc, "llr"):
            self.error(f"allocation {alloc.tag} never completed on the LLR port")
            return
        if desc.stat_en and not hasattr(alloc, "stat"):
            self.error(f"allocation {alloc.tag} never completed on the status port")
            return
        nbytes = desc.re_bytes
        self.counts["allocs"] += 1
        for index in range(desc.num_re):
            llr = alloc.llr[index * nbytes:(index + 1) * nbytes]
            if len(llr) < nbytes:
                return

            # The latency counts from the later of the RE's own last beats and the last a priori beat of every
            # RE ahead of it
            arrival = alloc.settled(index)
            if arrival is not None and self.apr_ahead is not None:
                arrival = max(arrival, self.apr_ahead)
            if desc.soft:
                own = alloc.apr_settle[index] if alloc.apr_settle is not None else None
                self.apr_ahead = None if own is None or self.apr_ahead is None else max(self.apr_ahead, own)

            stat = alloc.stat[index] if desc.stat_en else None
            last_cycle = alloc.llr_cycles[(index + 1) * nbytes - 1]
            self.check_re(alloc, index, llr, stat, last_cycle, arrival)
            self.checked_res += 1

    def check_re(self, alloc, index, llr, stat, last_cycle, arrival=None):
        desc = alloc.desc
        where = f"allocation {alloc.tag} RE {index}"
        used = alloc.used[index]
        state = None
        if desc.soft:
            state = alloc.apr_state[index] if alloc.apr_state is not None else None
            if state is None:
                self.error(f"{where}: left before its a priori input was settled")
        erased = used is None or state == "erased"
        zapr = state == "zapr" and not erased
        settle = alloc.apr_settle[index] if state == "in" else None
        if settle is not None and last_cycle <= settle:
            self.error(f"{where}: left at cycle {last_cycle}, before its a priori bytes came in at {settle}")
        self.counts["zapr"] += zapr
        self.counts["res"] += 1
        if stat is not None and self.env.stat_wide:
            self.check_status_soft(where, desc, stat, erased, zapr)
        for value in llr:
            if value == -128 or abs(value) > desc.clip:
                self.error(f"{where}: LLR {value} outside the clip level {desc.clip}")
                break
        if erased:
            if any(llr):
                self.error(f"{where}: erased RE has nonzero LLRs")
        if stat is not None:
            if stat["index"] != index:
                self.error(f"{where}: status INDEX {stat['index']}")
            if stat["tag"] != alloc.tag:
                self.error(f"{where}: status TAG {stat['tag']}, expected {alloc.tag}")
            if stat["tail"] != model.tail_status(stat["nodes"], desc.avg, desc.unlimited or erased):
                self.error(f"{where}: TAIL {stat['tail']} with NODES {stat['nodes']} and AVG {desc.avg}")
            if stat["eras"] != int(erased):
                self.error(f"{where}: ERAS {stat['eras']}, expected {int(erased)}")
            self.counts["nodes"] += stat["nodes"]
            self.counts["exh"] += stat["exh"]
            self.counts["cap"] += stat["capl"]
            self.counts["cut"] += stat["cut"]
            self.counts["tail"] += stat["tail"]
            if not (desc.unlimited or erased):
                self.counts["overdraw"] += max(0, stat["nodes"] - desc.avg)
                self.counts["net"] += stat["nodes"] - desc.avg
        latency = None if erased or arrival is None else last_cycle - arrival
        if erased:
            self.counts["unknown"] += stat is None
            self.records.append(Record(alloc, index, llr, stat, None, None, latency))
            return

        # Expected node limit
        if stat is None:
            if not desc.unlimited:
                self.counts["unknown"] += 1
                self.records.append(Record(alloc, index, llr, stat, None, None, latency))
                return
            limit = None
        else:
            self.check_status_fields(where, desc, stat)
            if stat["done"]:
                limit = None if desc.unlimited else stat["grant"]
            elif stat["nlim"]:
                limit = None
            else:
                limit = stat["nodes"]
            if limit is not None and not desc.layers <= limit <= NODE_LIMIT:
                self.error(f"{where}: node limit {limit} cannot be replayed")
                self.records.append(Record(alloc, index, llr, stat, None, limit, latency))
                return
        la = alloc.apr_taken[index] if desc.soft else None
        det = self.run_model(desc, used, limit, alloc.pilot(index), la)
        res = det.res
        if stat is None:
            self.counts["nodes"] += res.nodes
        if llr != det.llr:
            self.error(f"{where}: LLRs {llr} expected {det.llr} (nodes {res.nodes}, {res.ending})")
        ml_out = list(det.hard) if desc.soft else model.output_bits(det.qr, res.ml_bits, desc.qm)

        # Sign rule: every LLR of a hard RE and every a posteriori LLR of a soft one
        if not desc.soft or desc.post:
            for bit, value in enumerate(llr):
                if value and (value < 0) != bool(ml_out[bit]):
                    self.error(f"{where}: LLR {bit} sign disagrees with ML bit {ml_out[bit]}")
                    break
        if stat is not None and self.env.stat_wide:
            hard = sum(int(bit) << position for position, bit in enumerate(ml_out))
            if stat["hard"] != hard:
                self.error(f"{where}: HARD 0x{stat['hard']:08x}, model 0x{hard:08x}")
            if not desc.soft or desc.post:
                for bit, value in enumerate(llr):
                    if value and (value < 0) != bool((stat["hard"] >> bit) & 1):
                        self.error(f"{where}: LLR {bit} sign disagrees with status HARD 0x{stat['hard']:08x}")
                        break
        if stat is not None:
            ending = "done" if stat["done"] else "nlim" if stat["nlim"] else "grant"
            if res.ending != ending:
                self.error(f"{where}: model ends '{res.ending}', status flags say '{ending}'")
            if res.nodes != stat["nodes"]:
                self.error(f"{where}: NODES {stat['nodes']}, model {res.nodes}")
            if int(res.tail) != stat["tail"]:
                self.error(f"{where}: TAIL {stat['tail']}, model {int(res.tail)}")
            zdiag = int(any(det.qr.zdiag[:desc.layers]))
            if stat["zdiag"] != zdiag:
                self.error(f"{where}: ZDIAG {stat['zdiag']}, model {zdiag}")
        if desc.unlimited:
            pass
        elif latency is None:
            self.latency_unknown += 1
        elif self.check_latency and arrival < self.ready_since:
            self.latency_stalled += 1
        elif self.check_latency:
            self.latency_max = max(self.latency_max, latency)
            self.latency_checked += 1
            if latency > 4 * desc.cap + 200:
                self.error(f"{where}: latency {latency} cycles, bound {4 * desc.cap + 200}")
        self.records.append(Record(alloc, index, llr, stat, det, limit, latency))

    def check_status_soft(self, where, desc, stat, erased, zapr):
        if stat["zapr"] != int(zapr):
            self.error(f"{where}: ZAPR {stat['zapr']}, expected {int(zapr)}")
        if stat["reserved"]:
            self.error(f"{where}: status bits 127:97 are 0x{stat['reserved']:x}")
        if stat["hard"] >> desc.re_bytes:
            self.error(f"{where}: HARD 0x{stat['hard']:08x} has bits past L Qm = {desc.re_bytes}")
        if erased and stat["hard"]:
            self.error(f"{where}: erased RE with HARD 0x{stat['hard']:08x}")

    def check_status_fields(self, where, desc, stat):
        endings = stat["done"] + stat["exh"] + stat["cut"] + stat["nlim"]
        if endings != 1:
            self.error(f"{where}: {endings} ending flags in status {stat}")
        if desc.unlimited:
            if stat["grant"] != NODE_LIMIT:
                self.error(f"{where}: unlimited RE with GRANT {stat['grant']}")
            if stat["exh"] or stat["capl"] or stat["cut"]:
                self.error(f"{where}: unlimited RE with a budget flag {stat}")
            if stat["nlim"] and stat["nodes"] != NODE_LIMIT:
                self.error(f"{where}: NLIM with NODES {stat['nodes']}")
        else:
            if not desc.layers <= stat["grant"] <= desc.cap:
                self.error(f"{where}: GRANT {stat['grant']} outside {desc.layers}..{desc.cap}")
            if stat["nodes"] > stat["grant"]:
                self.error(f"{where}: NODES {stat['nodes']} above GRANT {stat['grant']}")
            if stat["nlim"]:
                self.error(f"{where}: budgeted RE with NLIM")
            if stat["exh"] and stat["nodes"] != stat["grant"]:
                self.error(f"{where}: EXH with NODES {stat['nodes']} below GRANT {stat['grant']}")
            capl = int(bool(stat["exh"]) and stat["grant"] == desc.cap)
            if stat["capl"] != capl:
                self.error(f"{where}: CAPL {stat['capl']}, expected {capl}")
            if self.check_pool_rules:
                self.check_grant(where, desc, stat)
        if stat["nodes"] < desc.layers:
            self.error(f"{where}: NODES {stat['nodes']} below the first leaf")

    def check_grant(self, where, desc, stat):
        # Top-ups are asked for only with 8 nodes or fewer left, so a grant past AVG was raised by a context
        # that went on to count at least the nodes it held when it asked
        grant, nodes = stat["grant"], stat["nodes"]
        if grant <= desc.avg:
            return
        if desc.layers == 1:
            self.error(f"{where}: one-layer RE with GRANT {grant} above AVG {desc.avg}, it never asks")
        if nodes < grant - model.TOPUP_MAX - model.TOPUP_ASK:
            self.error(f"{where}: GRANT {grant} with NODES {nodes}, the last top-up came before the context "
                       f"could ask for it")

    def check_all(self):
        if self.checked:
            return
        self.checked = True
        self.settle_apr()
        epoch = None
        for alloc in self.expected:
            if alloc.epoch != epoch:
                epoch = alloc.epoch
                self.apr_ahead = 0
            self.check_alloc(alloc)


def decode_status(word):
    return {
        "nodes": word & 0x3FFFF,
        "grant": (word >> 18) & 0x3FFFF,
        "tag": (word >> 36) & 0xF,
        "exh": (word >> 40) & 1,
        "capl": (word >> 41) & 1,
        "cut": (word >> 42) & 1,
        "eras": (word >> 43) & 1,
        "zdiag": (word >> 44) & 1,
        "nlim": (word >> 45) & 1,
        "done": (word >> 46) & 1,
        "tail": (word >> 47) & 1,
        "index": (word >> 48) & 0xFFFF,
        "hard": (word >> 64) & 0xFFFFFFFF,
        "zapr": (word >> 96) & 1,
        "reserved": word >> 97,
    }


# ENVIRONMENT
class Env:
    live = None  # the environment of the running test, whose coroutines drive the ports

    def __init__(self, dut, seed=None, descent="lookahead"):
        previous = Env.live
        if previous is not None:
            previous.close()
            assert previous.finished, "an earlier environment of this test was never finished"
        Env.live = self
        self.finished = False
        self.tasks = []
        self.dut = dut
        self.log = dut._log
        self.seed = seed if seed is not None else int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.in_reset = False  # rst_n low
        self.release_edges = 0  # synchronizer edges after rst_n rises, still checked as reset
        self.reset_seen = False
        self.power_up_edge = True
        self.pool_max = POOL_MAX_RESET
        dut.rst_n.value = 1
        self.clock = Clock(dut.clk, CLK_PS, unit="ps")
        self.clock.start()
        self.apb = Apb(dut, self)
        self.driver = Driver(dut, self, self.seed + 1)
        self.has_apr = has_port(dut, "s_axis_apr_tvalid")
        self.apr = AprDriver(dut, self, self.seed + 5) if self.has_apr else None
        self.stat_wide = len(dut.m_axis_stat_tdata.value) >= 128
        self.source = Source(self.seed + 2)
        self.llr = Sink(dut, self, "m_axis_llr", self.seed + 3, True)
        self.stat = Sink(dut, self, "m_axis_stat", self.seed + 4, False)
        self.sb = Scoreboard(self)
        self.sb.descent = descent
        self.llr.listeners.append(self.sb.on_llr)
        self.stat.listeners.append(self.sb.on_stat)
        self.spawn(self.llr.run())
        self.spawn(self.stat.run())
        self.pool_reads = []
        self.reset_violations = []
        self.reset_event = Event()
        self.spawn(self._reset_monitor())

    def spawn(self, coro):
        """Starts a coroutine that lives as long as the environment."""
        task = cocotb.start_soon(coro)
        self.tasks.append(task)
        return task

    def stop_tasks(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()
        self.tasks = []
        self.dut.psel.value = 0
        self.dut.penable.value = 0

    def close(self):
        """Stops every coroutine and the clock, so that a later environment drives the ports alone."""
        self.stop_tasks()
        if self.clock is not None:
            self.clock.stop()
            self.clock = None
        if Env.live is self:
            Env.live = None

    async def _reset_monitor(self):
        dut = self.dut
        while True:
            if not self.in_reset and not self.release_edges:
                await self.reset_event.wait()
                self.reset_event.clear()
            await RisingEdge(dut.clk)
            checked = self.in_reset or self.release_edges > 0
            if not self.in_reset and self.release_edges:
                self.release_edges -= 1
            # A flop that starts from a random state with its reset already low sees no
            # falling edge in simulation and clears at the first clock edge, so the first
            # edge of the power-up reset is not checked. Later resets are checked from
            # their first edge.
            if self.in_reset and self.power_up_edge:
                self.power_up_edge = False
                continue
            if checked:
                names = ("s_axis_tready", "pready", "m_axis_llr_tvalid", "m_axis_stat_tvalid")
                if self.has_apr:
                    names += ("s_axis_apr_tready",)
                for name in names:
                    value = getattr(dut, name).value
                    if not value.is_resolvable or int(value):
                        self.reset_violations.append(f"{name} is {value} at cycle {now()} in reset")

    async def assert_reset(self, cycles, delay_ps=None):
        """Drives rst_n low between clock edges, since the reset is asynchronous, and releases it after the
        given number of cycles, at a falling edge. With delay_ps rst_n falls that long from now instead of at
        the next falling edge."""
        dut = self.dut
        if delay_ps is None:
            await FallingEdge(dut.clk)
        else:
            await Timer(delay_ps, "ps")
        dut.rst_n.value = 0
        await Timer(1, "ns")
        self.in_reset = True
        self.reset_seen = True
        self.reset_event.set()
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self.release_edges = 2
        self.llr.flush()
        self.stat.flush()
        self.sb.discard_in_flight()
        self.pool_max = POOL_MAX_RESET

    async def reset(self, cycles=10, release_wait=8):
        dut = self.dut
        self.driver.abort = self.driver.busy
        dut.psel.value = 0
        dut.penable.value = 0
        dut.s_axis_tvalid.value = 0
        if self.apr is not None:
            self.apr.abort = self.apr.busy
            dut.s_axis_apr_tvalid.value = 0
        await self.assert_reset(cycles)
        await ClockCycles(dut.clk, release_wait)

    async def start(self, enable=True, pool_max=None):
        await self.reset()
        assert await self.apb.read(REG_ID) == ID_VALUE, "ID register"
        if pool_max is not None:
            await self.apb.write(REG_POOL_MAX, pool_max)
            self.pool_max = pool_max
        if enable:
            await self.apb.write(REG_CTRL, 1)

    async def push(self, desc, expect_error=0):
        for offset, word in zip((REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3), desc.words()):
            await self.apb.write(offset, word)
        return await self.apb.write(REG_PUSH, 1, expect_error=bool(expect_error))

    def need_apr(self):
        assert self.has_apr, "the design has no a priori port s_axis_apr, so soft input cannot run"
        assert self.stat_wide, "the design's status port is narrower than 128 bits, so HARD and ZAPR cannot be checked"

    async def submit(self, alloc):
        if alloc.desc.soft:
            self.need_apr()
        await self.push(alloc.desc)
        self.sb.expect(alloc)

    async def send_apr(self, alloc, **kwargs):
        self.need_apr()
        return await self.apr.send(alloc.apr_beats, alloc, **kwargs)

    def make(self, desc, snr_db=20.0, **kwargs):
        return self.source.make(desc, snr_db, **kwargs)

    async def send(self, alloc, **kwargs):
        await self.driver.send(alloc.beats, alloc, **kwargs)

    async def queue_held(self):
        return (await self.apb.read(REG_STATUS) >> 8) & 0x1F

    async def run(self, allocs, drain=True, drain_cycles=None, gap_cycles=0, apr_gap_cycles=0):
        """Pushes descriptors while the queue has room and streams the allocations in order behind them. The a
        priori bytes of soft allocations go on their own stream at the same time."""
        async def sender():
            for alloc in allocs:
                while alloc.tag < 0:
                    await ClockCycles(self.dut.clk, 8)
                await self.send(alloc)
                if gap_cycles:
                    await ClockCycles(self.dut.clk, gap_cycles)

        async def apr_sender():
            for alloc in soft:
                while alloc.tag < 0:
                    await ClockCycles(self.dut.clk, 8)
                await self.send_apr(alloc)
                if apr_gap_cycles:
                    await ClockCycles(self.dut.clk, apr_gap_cycles)

        soft = [alloc for alloc in allocs if alloc.desc.soft]
        if soft:
            self.need_apr()
        task = self.spawn(sender())
        apr_task = self.spawn(apr_sender()) if soft else None
        for alloc in allocs:
            while await self.queue_held() >= QUEUE_DEPTH - 1:
                await ClockCycles(self.dut.clk, 32)
            await self.submit(alloc)
        await task
        if apr_task is not None:
            await apr_task
        if drain:
            await self.drain(drain_cycles)

    async def drain(self, limit=None):
        """Waits until every expected allocation has left, within a bound of cycles."""
        if limit is None:
            pending = self.sb.pending_llr()
            limit = 10000 + sum(a.desc.num_re * (2000 if a.desc.unlimited else 16) for a in pending)
        start = now()
        while not self.sb.idle():
            await ClockCycles(self.dut.clk, 32)
            if now() - start > limit:
                raise AssertionError(f"outputs still missing after {limit} cycles: "
                                     f"{len(self.sb.pending_llr())} allocations pending")
        await ClockCycles(self.dut.clk, 64)

    async def read_pool(self):
        word = await self.apb.read(REG_POOL)
        free, lent = word & 0xFFF, (word >> 16) & 0xFFF
        self.pool_reads.append((now(), free, lent))
        assert free + lent <= self.pool_max, f"pool overdrawn: P {free} + B {lent} > POOL_MAX {self.pool_max}"
        return free, lent

    async def check_pool_idle(self):
        """Once the block is idle every lent node must be back. The exact P depends on the order of
        completions, which the ports do not show, and the dispatcher checker holds it to that value. Here P
        must lie between POOL_MAX less every node spent past AVG and POOL_MAX less the sum of n - A over all
        REs. Without the node counts of every RE only B is checked."""
        free, lent = await self.read_pool()
        counts = self.sb.counts
        floor = 0 if counts["unknown"] else max(0, self.pool_max - counts["overdraw"])
        top = self.pool_max if counts["unknown"] else self.pool_max - max(0, counts["net"])
        assert lent == 0 and floor <= free <= top, \
            f"idle pool holds P {free}, B {lent}, expected P in [{floor}, {top}], B 0"

    async def pool_watch(self, every=200):
        while True:
            await ClockCycles(self.dut.clk, every)
            if not self.in_reset:
                await self.read_pool()

    async def check_counters(self, err_events=None, err_bits=None):
        wrong = await self.counter_mismatches(err_events, err_bits)
        assert not wrong, "counters: " + "; ".join(wrong)

    async def counter_mismatches(self, err_events=None, err_bits=None):
        """Reads every counter and compares it with the status stream, the model's node counts of REs without
        status and, when given, the error events and ERR bits."""
        self.sb.check_all()
        counts = self.sb.counts
        assert counts["unknown"] == 0, f"{counts['unknown']} REs have no status and no predictable node count"
        expected = {
            "RE_COUNT": (REG_RE_COUNT, counts["res"]),
            "EXH_COUNT": (REG_EXH_COUNT, counts["exh"]),
            "CAP_COUNT": (REG_CAP_COUNT, counts["cap"]),
            "CUT_COUNT": (REG_CUT_COUNT, counts["cut"]),
            "TAIL_COUNT": (REG_TAIL_COUNT, counts["tail"]),
            "ALLOC_COUNT": (REG_ALLOC_COUNT, counts["allocs"]),
        }
        if err_events is not None:
            expected["ERR_COUNT"] = (REG_ERR_COUNT, err_events)
        if err_bits is not None:
            expected["ERR"] = (REG_ERR, err_bits)
        if self.has_apr:
            expected["ZAPR_COUNT"] = (REG_ZAPR_COUNT, counts["zapr"])
        wrong = []
        for name, (offset, value) in expected.items():
            seen = await self.apb.read(offset)
            self.log.info(f"{name} {seen}, expected {value & 0xFFFFFFFF}")
            if seen != value & 0xFFFFFFFF:
                wrong.append(f"{name} {seen}, expected {value & 0xFFFFFFFF}")
        low = await self.apb.read(REG_NODES_LO)
        high = await self.apb.read(REG_NODES_HI)
        total = counts["nodes"] & ((1 << 48) - 1)
        self.log.info(f"node total {high << 32 | low}, expected {total}")
        if high << 32 | low != total:
            wrong.append(f"node total {high << 32 | low}, expected {total}")
        for text in wrong:
            self.log.error(text)
        return wrong

    def finish(self):
        """Stops the sinks, monitors and helpers, runs the model over everything received and fails on any error
        seen. The clock keeps running for register reads until the environment is closed."""
        self.stop_tasks()
        self.finished = True
        self.sb.check_all()
        errors = self.reset_violations + self.llr.errors + self.stat.errors + self.sb.errors
        self.log.info(f"{self.sb.checked_res} REs checked against the model, worst latency "
                      f"{self.sb.latency_max} cycles over {self.sb.latency_checked} REs, "
                      f"{self.sb.latency_unknown} budgeted REs without an arrival cycle")
        assert not errors, f"{len(errors)} errors, first: " + "; ".join(errors[:5])


def has_port(dut, name):
    try:
        getattr(dut, name)
    except AttributeError:
        return False
    return True


def apply_view(allocs, beats):
    """Sets what ingest takes for each allocation from the beats actually sent."""
    view = ingest_view([a.desc for a in allocs], beats)
    for alloc, used in zip(allocs, view.used):
        alloc.used = used
        alloc.erased = {index for index, item in enumerate(used) if item is None}
    return view


def set_arrivals(allocs, view, cycles):
    """Sets each RE's arrival to the cycle of the beat that ingest took for it, from the cycles of a beat
    sequence sent as one, so that REs behind a lost or repeated beat are timed from their own beat."""
    for alloc, positions in zip(allocs, view.positions):
        alloc.rx_cycle = {index: cycles[position] for index, position in enumerate(positions)
                          if position is not None and position < len(cycles)}


def hard_bits(llr):
    return [1 if value < 0 else 0 for value in llr]


async def zero_diagonal_case(dut, order):
    """Two identical columns give a zero R diagonal; the layer is still searched, so its LLRs are not all zero."""
    env = Env(dut)
    await env.start()
    allocs = [
        env.make(Desc(nprb=2, layers=4, qm=4, order=order, avg=64, cap=256, alloc_num=1), snr_db=20,
                 channel_fn=twin_columns),
        env.make(Desc(nprb=1, layers=2, qm=6, order=order, unlimited=True, radius=1, clip=60, alloc_num=2),
                 snr_db=20, channel_fn=twin_columns),
    ]
    await env.run(allocs)
    env.finish()
    for alloc in allocs:
        flagged = [record for record in env.sb.records
                   if record.alloc is alloc and record.det is not None and any(record.det.qr.zdiag)]
        assert flagged, f"allocation {alloc.tag}: the twin columns gave no zero diagonal"
        assert all(record.stat["zdiag"] for record in flagged if record.stat is not None), "ZDIAG missing"
        qm = alloc.desc.qm
        nonzero = 0
        for record in flagged:
            layer = record.det.qr.order[record.det.qr.zdiag.index(True)]
            nonzero += any(record.llr[layer * qm:(layer + 1) * qm])
        dut._log.info(f"allocation {alloc.tag}: {nonzero} of {len(flagged)} zero-diagonal layers "
                      f"have nonzero LLRs")
        assert nonzero > 0, f"allocation {alloc.tag}: every zero-diagonal layer left all-zero LLRs"
    return env


async def reorder_stall(env, alloc):
    """Holds both sinks until the input has stopped moving for 2,000 cycles, then releases them and drains.
    Returns the number of REs taken during the stall."""
    dut = env.dut
    env.sb.check_latency = False
    env.llr.set_ready(hold=True)
    env.stat.set_ready(hold=True)
    await env.submit(alloc)
    sender = env.spawn(env.send(alloc))

    # Wait for the input to stop moving
    quiet = 0
    seen = env.driver.accepted
    while quiet < 2000:
        await ClockCycles(dut.clk, 100)
        quiet = quiet + 100 if env.driver.accepted == seen else 0
        seen = env.driver.accepted
    held = len(alloc.rx_cycle)
    dut._log.info(f"input stalled with {held} of {alloc.desc.num_re} REs accepted")
    assert held >= ROB_SLOTS, f"input stalled at {held} REs, before the reorder buffer was full"
    assert held < alloc.desc.num_re, "the input never stalled"
    await env.read_pool()

    env.llr.set_ready()
    env.stat.set_ready()
    await sender
    await env.drain()
    return held


async def partial_flush(dut, pause_beat):
    """One PRB, one layer, QPSK, with a pause after the given beat. Everything received before the pause must
    leave during it, which takes a flushed partial beat."""
    env = Env(dut)
    await env.start()
    desc = Desc(nprb=1, nsym=2, layers=1, qm=2, group=4, avg=8, cap=16, alloc_num=21)
    alloc = env.make(desc, snr_db=20)
    after = env.make(Desc(nprb=1, layers=2, qm=4, group=4, avg=16, cap=32, alloc_num=22), snr_db=20)
    await env.submit(alloc)
    await env.submit(after)
    beats = []
    env.llr.listeners.append(lambda cycle, data, keep, last, user: beats.append((cycle, keep, last)))
    await env.send(alloc, pause_after={pause_beat: 4 * desc.cap + 400})
    await env.send(after)
    await env.drain()
    env.finish()

    resume = alloc.beat_cycles[pause_beat + 1]
    before = [(cycle, keep) for cycle, keep, _ in beats if cycle < resume]
    sent = sum(bin(keep).count("1") for _, keep in before)
    received = sum(1 for beat in alloc.beats[:pause_beat + 1] if beat.re >= 0)
    assert sent == received * desc.re_bytes, \
        f"{sent} LLR bytes left during the pause, {received * desc.re_bytes} expected"
    assert before and before[-1][1] != 0xFFFF, "no partial beat was flushed during the pause"
    return env


class ErrorCount(logging.Handler):
    def __init__(self):
        super().__init__(logging.ERROR)
        self.records = []

    def emit(self, record):
        self.records.append(record.getMessage())


async def misorder_trial(env, beat_delay, access=None, settle=0):
    """After a reset, offers one stray beat beat_delay cycles after a start edge, and runs access() settle cycles
    after it. Returns the edge at which MISORDER was set (seen on irq) and the edge at which the access completed,
    both counted from the start, and the access's result."""
    dut = env.dut
    apb = env.apb
    await env.reset()
    await apb.write(REG_ERR_EN, ERR_MISORDER)
    await apb.write(REG_CTRL, 1)
    await env.push(Desc(alloc_num=1))
    await ClockCycles(dut.clk, 20)
    await RisingEdge(dut.clk)
    start = now()
    rise = None

    async def stray():
        if beat_delay:
            await ClockCycles(dut.clk, beat_delay)
        await env.driver.send([Beat(0, KIND_RX, 0)])

    async def watch():
        nonlocal rise
        for _ in range(60):
            await RisingEdge(dut.clk)
            if rise is None and int(dut.irq.value):
                rise = now() - 1 - start

    sender = env.spawn(stray())
    watcher = env.spawn(watch())
    result = access_edge = None
    if access is not None:
        if settle:
            await ClockCycles(dut.clk, settle)
        result = await access()
        access_edge = apb.last_edge - start
    await sender
    await watcher
    return rise, access_edge, result


async def bounded(dut, coro, cycles):
    """Runs a test body under a watchdog of simulated cycles. The test fails on any error logged while it ran,
    and when it leaves an environment unfinished."""
    Env.live = None
    errors = ErrorCount()
    logging.getLogger().addHandler(errors)
    try:
        result = await with_timeout(coro, cycles * CLK_PS, "ps")
    finally:
        logging.getLogger().removeHandler(errors)
        left = Env.live
        if left is not None:
            left.close()
    assert left is None or left.finished, "the test left its environment running without finish()"
    assert not errors.records, f"{len(errors.records)} errors logged, first: " + "; ".join(errors.records[:3])
    return result
