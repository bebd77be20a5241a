import numpy as np

from dv.model import detect as detect_unit
from dv.model import qr as qr_unit
from dv.model.pkg import *  # noqa: F401,F403
from dv.model.pkg import (
    BITS_AXIS_MAX,
    DU_MARK,
    DU_PHASE,
    DU_PPDU,
    DU_PPDU_NUM,
    DU_SKIP,
    DU_SLOPE,
    DU_START,
    DU_SYMBOL,
    LANE_LLR,
    CHAINS_CODE,
    LATENCY,
    LLR_TUSER_W,
    LU_LANE_VALID,
    LU_NO_CHANNEL,
    LU_PPDU,
    LU_RU_IDX,
    LU_SYMBOL,
    LU_TONE,
    LU_USER,
    N_RX,
    N_STREAM,
    N_TONE,
    RU_ENTRIES,
    SYMCNT_W,
)
from dv.model.record import Records

from dv.model.pkg import AP_TKEEP_W, AU_PPDU, AU_SYMBOL, AU_TONE, GAIN_A_W, PPDU_NUM_W

BLOCK_ID = 0x48534401

# a priori tags
PPDU_COUNT = 1 << PPDU_NUM_W
SYMBOL_MASK = (1 << SYMCNT_W) - 1

# whether detect.ToneJob takes the a priori bytes and gain of each tone
APRIORI_CORE = "ap_llr" in detect_unit.ToneJob.__init__.__code__.co_varnames

# bank states
INVALID, WRITING, READY, ACTIVE, ACTIVE_WRITING = range(5)

# irq bits
IRQ_FRAMING, IRQ_MISSING, IRQ_DEADLINE, IRQ_TIMER, IRQ_SATURATION, IRQ_APRIORI, IRQ_AP_TIMEOUT = range(7)
IRQ_BITS = 0x7F

# counters
C_SYMBOLS, C_TONES, C_SETS, C_SWAPS, C_FRAMING, C_MISSING, C_DEADLINE, C_SATURATIONS, C_CLIPS, C_APRIORI = range(10)
INPUT_COUNTERS = (C_SYMBOLS, C_SETS, C_SWAPS, C_FRAMING, C_MISSING, C_APRIORI)
OUTPUT_COUNTERS = (C_TONES, C_DEADLINE, C_SATURATIONS, C_CLIPS)
N_COUNTERS = 10

# register map
A_ID, A_CTRL, A_STATUS, A_IRQ_STATUS, A_IRQ_ENABLE, A_LATENCY = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014
A_GAIN, A_CLIP, A_DEADLINE, A_APRIORI = 0x020, 0x024, 0x028, 0x02C
A_COUNT, A_LAST_COUNT, A_RU_WINDOW = 0x100, 0x140, 0x800

RESET_GAIN = 0x0400
RESET_CLIP = 0x7F

# apriori register fields
AP_ENABLE = 0x0000_0001
AP_WAIT_SHIFT = 8
AP_WAIT_W = 4
AP_GAIN_SHIFT = 16
APRIORI_BITS = AP_ENABLE | ((1 << AP_WAIT_W) - 1) << AP_WAIT_SHIFT | ((1 << GAIN_A_W) - 1) << AP_GAIN_SHIFT

# ctrl bits
CTRL_COMMIT = 0x1
CTRL_AP_ARM = 0x2

STATUS_FLUSHING = 11


def wait_limit(code):
    """Cycles of the a priori wait limit that AP_WAIT code sets, 0 for none."""
    return 0 if code == 0 else 1 << (code + 9)


# what AprioriPairing.decide gives for a data beat that waits on an empty slice until the wait limit
TIMED_OUT = -2

# a set of at most this many beats, given just before the data that use it, has no record written yet
FRESH_LIMIT = qr_unit.SQR_DEPTH // 2

# deadline misses and timer overflows depend on cycle timing, so the testbench predicts these bits
TIMING_FLAGS = (1 << IRQ_DEADLINE) | (1 << IRQ_TIMER)


def timing_bits(address):
    address &= 0xFFC
    if address == A_IRQ_STATUS:
        return TIMING_FLAGS
    if address in (A_COUNT + 4 * C_DEADLINE, A_LAST_COUNT + 4 * C_DEADLINE):
        return 0xFFFFFFFF
    return 0


def lane_tdata(llr):
    """TDATA of one LLR or a priori beat: byte j of lane t from llr[t, j]."""
    value = 0
    for t in range(N_STREAM):
        for j in range(LANE_LLR):
            value |= (int(llr[t, j]) & 0xFF) << (8 * (LANE_LLR * t + j))
    return value


def lane_tkeep(keep):
    """TKEEP of the same beat, one bit per byte."""
    value = 0
    for t in range(N_STREAM):
        for j in range(LANE_LLR):
            value |= int(keep[t, j]) << (LANE_LLR * t + j)
    return value


class ModelError(Exception):
    """The stimulus leaves the transaction-level model without a defined outcome."""


# ru entries
def ru_entry(first_tone, active=True, last=False, streams=N_STREAM, users=(0,) * N_STREAM, modulation=(1,) * N_STREAM):
    value = (first_tone & 0xFFF) | (int(active) << 12) | (int(last) << 13) | (((streams - 1) & 3) << 14)
    # the window has four stream slots at every build, and slots past the given tuples take user 0 and BPSK
    for t in range(min(4, len(users))):
        value |= (users[t] & 0xFF) << (16 + 8 * t)
    for t in range(min(4, len(modulation))):
        value |= (modulation[t] & 7) << (48 + 3 * t)
    return value


def build_modulations():
    """Constellation codes whose axes fit PAM_MAX of the build."""
    return [code for code in range(8) if bits_per_axis(code, False) <= BITS_AXIS_MAX]


def ru_held(value):
    """A 64-bit entry as the table holds it. First tone bits from TONE_W up and the user and constellation
    of streams past N_STREAM read 0, and the stream count and each constellation saturate at the build's
    largest, which changes nothing at the shipped build."""
    largest = max(build_modulations())
    held = value & ~0x0FFF_FFFF_FFFF_FFFF
    held |= value & (N_TONE - 1)
    held |= value & (3 << 12)
    held |= min((value >> 14) & 3, N_STREAM - 1) << 14
    for t in range(N_STREAM):
        held |= value & (0xFF << (16 + 8 * t))
        held |= min((value >> (48 + 3 * t)) & 7, largest) << (48 + 3 * t)
    return held


def ru_fields(value):
    return {
        "first_tone": value & 0xFFF,
        "active": bool((value >> 12) & 1),
        "last": bool((value >> 13) & 1),
        "streams": ((value >> 14) & 3) + 1,
        "users": [(value >> (16 + 8 * t)) & 0xFF for t in range(N_STREAM)],
        "modulation": [(value >> (48 + 3 * t)) & 7 for t in range(N_STREAM)],
    }


# port beats
class ChannelBeats:
    def __init__(self, h, nv, first, last):
        self.h = np.asarray(h, dtype=np.int64).reshape(-1, N_RX, N_STREAM, 2)
        count = self.h.shape[0]
        self.nv = np.broadcast_to(np.asarray(nv, dtype=np.int64), (count,)).copy()
        self.first = np.broadcast_to(np.asarray(first, dtype=bool), (count,)).copy()
        self.last = np.broadcast_to(np.asarray(last, dtype=bool), (count,)).copy()

    def __len__(self):
        return self.h.shape[0]

    @staticmethod
    def channel_set(h, nv):
        h = np.asarray(h, dtype=np.int64).reshape(-1, N_RX, N_STREAM, 2)
        count = h.shape[0]
        first = np.zeros(count, dtype=bool)
        last = np.zeros(count, dtype=bool)
        first[0] = True
        last[-1] = True
        return ChannelBeats(h, nv, first, last)

    @staticmethod
    def concat(parts):
        return ChannelBeats(*(np.concatenate([getattr(p, name) for p in parts]) for name in ("h", "nv", "first", "last")))

    def tdata(self, index):
        value = 0
        for r in range(N_RX):
            for c in range(N_STREAM):
                re, im = (int(v) & 0xFFF for v in self.h[index, r, c])
                value |= (re | (im << 12)) << (24 * (N_STREAM * r + c))
        return value | ((int(self.nv[index]) & 0xFFFF) << (24 * N_RX * N_STREAM))

    def tuser(self, index):
        return int(self.first[index])


class DataBeats:
    """Data port beats. symbol_number and ppdu_number are the sender's tag fields, read on start beats."""

    FIELDS = ("y", "skip", "start", "mark", "ppdu", "phase", "slope", "last", "symbol_number", "ppdu_number")

    def __init__(self, y, skip, start, mark, ppdu, phase, slope, last, symbol_number=0, ppdu_number=0):
        self.y = np.asarray(y, dtype=np.int64).reshape(-1, N_RX, 2)
        count = self.y.shape[0]

        def vector(value, dtype):
            return np.broadcast_to(np.asarray(value, dtype=dtype), (count,)).copy()

        self.skip = vector(skip, bool)
        self.start = vector(start, bool)
        self.mark = vector(mark, bool)
        self.ppdu = vector(ppdu, bool)
        self.phase = vector(phase, np.int64)
        self.slope = vector(slope, np.int64)
        self.last = vector(last, bool)
        self.symbol_number = vector(symbol_number, np.int64) & SYMBOL_MASK
        self.ppdu_number = vector(ppdu_number, np.int64) & (PPDU_COUNT - 1)

    def __len__(self):
        return self.y.shape[0]

    @staticmethod
    def symbol(y, skip=False, mark=False, ppdu=False, phase=0, slope=0, symbol_number=0, ppdu_number=0):
        y = np.asarray(y, dtype=np.int64).reshape(-1, N_RX, 2)
        count = y.shape[0]
        start = np.zeros(count, dtype=bool)
        start[0] = True
        last = np.zeros(count, dtype=bool)
        last[-1] = True
        flags = np.zeros(count, dtype=bool)
        mark_flags, ppdu_flags = flags.copy(), flags.copy()
        mark_flags[0], ppdu_flags[0] = mark, ppdu
        return DataBeats(y, skip, start, mark_flags, ppdu_flags, phase, slope, last, symbol_number, ppdu_number)

    @staticmethod
    def select(beats, rows):
        return DataBeats(*(getattr(beats, name)[rows] for name in DataBeats.FIELDS))

    @staticmethod
    def concat(parts):
        return DataBeats(*(np.concatenate([getattr(p, name) for p in parts]) for name in DataBeats.FIELDS))

    def tdata(self, index):
        value = 0
        for r in range(N_RX):
            re, im = (int(v) & 0xFFF for v in self.y[index, r])
            value |= (re | (im << 12)) << (24 * r)
        return value

    def tuser(self, index):
        return (
            (int(self.skip[index]) << DU_SKIP)
            | (int(self.start[index]) << DU_START)
            | (int(self.mark[index]) << DU_MARK)
            | (int(self.ppdu[index]) << DU_PPDU)
            | ((int(self.phase[index]) & 0xFFFF) << DU_PHASE)
            | ((int(self.slope[index]) & 0xFFFF) << DU_SLOPE)
            | (int(self.symbol_number[index]) << DU_SYMBOL)
            | (int(self.ppdu_number[index]) << DU_PPDU_NUM)
        )


class AprioriBeats:
    """A priori port beats: signed bytes in the LLR port's layout, TKEEP per byte, the tag (PPDU number, symbol,
    tone) that TUSER carries, and TLAST, which the port ignores."""

    FIELDS = ("llr", "keep", "ppdu", "symbol", "tone", "last")

    def __init__(self, llr, keep, ppdu, symbol, tone, last=False):
        self.llr = np.asarray(llr, dtype=np.int64).reshape(-1, N_STREAM, LANE_LLR)
        count = self.llr.shape[0]

        def vector(value, dtype):
            return np.broadcast_to(np.asarray(value, dtype=dtype), (count,)).copy()

        self.keep = np.broadcast_to(np.asarray(keep, dtype=bool), (count, N_STREAM, LANE_LLR)).copy()
        self.ppdu = vector(ppdu, np.int64) & (PPDU_COUNT - 1)
        self.symbol = vector(symbol, np.int64) & SYMBOL_MASK
        self.tone = vector(tone, np.int64) & (N_TONE - 1)
        self.last = vector(last, bool)
        if (self.llr < -128).any() or (self.llr > 127).any():
            raise ValueError("a priori bytes are signed 8-bit values")

    def __len__(self):
        return self.llr.shape[0]

    @staticmethod
    def symbol_stream(llr, keep=True, ppdu=0, symbol=0, first_tone=0, last=True):
        """The beats of one symbol's tones from first_tone on, with TLAST on the final beat unless asked not to."""
        llr = np.asarray(llr, dtype=np.int64).reshape(-1, N_STREAM, LANE_LLR)
        count = llr.shape[0]
        final = np.zeros(count, dtype=bool)
        if count:
            final[-1] = last
        return AprioriBeats(llr, keep, ppdu, symbol, first_tone + np.arange(count), final)

    @staticmethod
    def select(beats, rows):
        return AprioriBeats(*(getattr(beats, name)[rows] for name in AprioriBeats.FIELDS))

    @staticmethod
    def concat(parts):
        return AprioriBeats(*(np.concatenate([getattr(p, name) for p in parts]) for name in AprioriBeats.FIELDS))

    def tag(self, index):
        return int(self.ppdu[index]), int(self.symbol[index]), int(self.tone[index])

    def values(self, index):
        """The bytes as the port reads them, a byte without its TKEEP bit as 0."""
        return np.where(self.keep[index], self.llr[index], 0)

    def tdata(self, index):
        return lane_tdata(self.llr[index])

    def tkeep(self, index):
        return lane_tkeep(self.keep[index])

    def tuser(self, index):
        return int(self.tone[index]) << AU_TONE | int(self.symbol[index]) << AU_SYMBOL | int(self.ppdu[index]) << AU_PPDU


def tag_order(first, second):
    """-1, 0 or 1 as tag first is below, equal to or above tag second. Tags are (PPDU, symbol, tone), and PPDU
    numbers 1 to 7 above another are later, 8 to 15 above it earlier."""
    distance = (first[0] - second[0]) % PPDU_COUNT
    if distance:
        return 1 if distance < PPDU_COUNT // 2 else -1
    return (first[1:] > second[1:]) - (first[1:] < second[1:])


class AprioriPairing:
    """The a priori beats in the order the port takes them and the slice's decision for each data beat. The
    hardware drops a head as soon as a data beat above it is considered, or its PPDU is earlier than the
    current one, and the model when the next data beat looks past it. Heads leave in order either way, so
    both give the same joins and the same last beat to leave. Where the empty-slice rule decides a beat,
    the outcome must not depend on whether the next beat has arrived, which give() and decide() check."""

    def __init__(self):
        self.queue = []
        self.head = 0
        self.dropped = 0
        self.joined = 0
        self.last_left = None
        self.empty_decisions = []
        self.early_drops = set()
        # the current PPDU as the block sets it, and its value when each beat left
        self.current = 0
        self.left_current = []

    def give(self, beats, current_ppdu, waits=True):
        """current_ppdu: the data port's current PPDU where the beats are given. Beats that do not wait for the
        data may be presented as soon as the beat two places before them has left the slice, when the current
        PPDU may still be lower. A beat whose PPDU is earlier than any current PPDU it may meet may be dropped
        as soon as it arrives, so it must never be joined."""
        if len(beats) and self.empty_decisions and tag_order(beats.tag(0), self.empty_decisions[-1]) <= 0:
            raise ModelError(f"the empty slice gave tag {self.empty_decisions[-1]} zero bytes, but a priori beat "
                             f"{beats.tag(0)} may arrive before it is decided")
        self.empty_decisions = []
        for index in range(len(beats)):
            tag = beats.tag(index)
            position = len(self.queue)
            self.queue.append((beats.values(index), tag, bool(beats.last[index])))
            if waits:
                lowest = current_ppdu
            elif position < 2:
                lowest = 0
            else:
                lowest = self.left_current[position - 2] if position - 2 < len(self.left_current) else current_ppdu
            span = (current_ppdu - lowest) % PPDU_COUNT
            if any(tag_order((tag[0], 0, 0), ((lowest + step) % PPDU_COUNT, 0, 0)) < 0 for step in range(span + 1)):
                self.early_drops.add(position)

    @property
    def waiting(self):
        return len(self.queue) - self.head

    def _leave(self, dropped):
        self.last_left = (self.head, self.queue[self.head][1], self.queue[self.head][2])
        self.left_current.append(self.current)
        self.head += 1
        if dropped:
            self.dropped += 1
        else:
            self.joined += 1

    def drop_earlier_ppdu(self, ppdu, flushed=False):
        """flushed: the current PPDU is flushed, so its own heads are dropped as well."""
        while self.head < len(self.queue) and tag_order(self.queue[self.head][1][:1] + (0, 0), (ppdu, 0, 0)) < int(flushed):
            self._leave(True)

    def drop_below(self, tag):
        while self.head < len(self.queue) and tag_order(self.queue[self.head][1], tag) < 0:
            self._leave(True)

    def _ended(self, tag):
        """The last beat to leave had TLAST, belongs to the PPDU of tag and lies below it."""
        if self.last_left is None:
            return False
        _, left, tlast = self.last_left
        return tlast and left[0] == tag[0] and tag_order(left, tag) < 0

    def decide(self, tag, time_out=False):
        """A data beat with this tag needs an a priori beat. Returns (bytes or None, index of the a priori beat
        that decides it, or of the last one to leave before an empty slice decides it). With time_out the
        scenario expects a time-out where the beat would wait on an empty slice, and the index is TIMED_OUT."""
        while True:
            if self.head >= len(self.queue):
                if self._ended(tag):
                    if time_out:
                        raise ModelError(f"the empty slice after a TLAST beat decides the data beat of tag {tag}, "
                                         f"which the scenario expects to time out")
                    self.empty_decisions.append(tag)
                    return None, self.last_left[0]
                if time_out:
                    return None, TIMED_OUT
                raise ModelError(f"the data beat of tag {tag} waits for an a priori beat that was never given")
            index = self.head
            values, head_tag, _ = self.queue[index]
            order = tag_order(head_tag, tag)
            if order <= 0 and self._ended(tag):
                raise ModelError(f"whether the data beat of tag {tag} takes zero bytes from an empty slice or "
                                 f"meets a priori beat {head_tag} depends on timing")
            if order < 0:
                self._leave(True)
                continue
            if order == 0:
                if index in self.early_drops:
                    raise ModelError(f"a priori beat {head_tag} may be presented while its PPDU is earlier than the "
                                     f"current one, so whether it is dropped on arrival depends on timing")
                self._leave(False)
                return values, index
            return None, index


TUSER_ALL = (1 << LLR_TUSER_W) - 1


class LlrBeats:
    """Output beats in order. tuser_mask marks the tag bits that the model predicts."""

    def __init__(self, count=0):
        self.llr = np.zeros((count, N_STREAM, LANE_LLR), dtype=np.int64)
        self.keep = np.zeros((count, N_STREAM, LANE_LLR), dtype=bool)
        self.tone = np.zeros(count, dtype=np.int64)
        self.symbol = np.zeros(count, dtype=np.int64)
        self.users = np.zeros((count, N_STREAM), dtype=np.int64)
        self.lane_valid = np.zeros((count, N_STREAM), dtype=bool)
        self.ru_index = np.zeros(count, dtype=np.int64)
        self.ppdu = np.zeros(count, dtype=bool)
        self.no_channel = np.zeros(count, dtype=bool)
        self.last = np.zeros(count, dtype=bool)
        self.tuser_mask = np.full(count, TUSER_ALL, dtype=object)
        self.saturated = np.zeros(count, dtype=bool)
        self.clipped = np.zeros(count, dtype=bool)
        self.unsorted = np.zeros(count, dtype=bool)
        self.ap_llr = np.zeros((count, N_STREAM, LANE_LLR), dtype=np.int64)
        self.ap_gain = np.zeros(count, dtype=np.int64)
        # the pairing tag of each tone, and the a priori beat it joined (counted from 0 at the port) or -1
        self.pair_tag = np.zeros((count, 3), dtype=np.int64)
        self.ap_source = np.full(count, -1, dtype=np.int64)

    FIELDS = ("llr", "keep", "tone", "symbol", "users", "lane_valid", "ru_index", "ppdu", "no_channel", "last", "tuser_mask", "saturated", "clipped", "unsorted", "ap_llr", "ap_gain", "pair_tag", "ap_source")

    def __len__(self):
        return self.tone.shape[0]

    @staticmethod
    def concat(parts):
        out = LlrBeats(0)
        for name in LlrBeats.FIELDS:
            setattr(out, name, np.concatenate([getattr(p, name) for p in parts]) if parts else getattr(out, name))
        return out

    def tdata(self, index):
        return lane_tdata(self.llr[index])

    def tkeep(self, index):
        return lane_tkeep(self.keep[index])

    def tuser(self, index):
        value = (int(self.tone[index]) << LU_TONE) | (int(self.symbol[index]) << LU_SYMBOL)
        for t in range(N_STREAM):
            value |= int(self.users[index, t]) << (LU_USER + 8 * t)
            value |= int(self.lane_valid[index, t]) << (LU_LANE_VALID + t)
        value |= int(self.ru_index[index]) << LU_RU_IDX
        value |= int(self.ppdu[index]) << LU_PPDU
        value |= int(self.no_channel[index]) << LU_NO_CHANNEL
        return value


class Bank:
    def __init__(self):
        self.state = INVALID
        self.records = None
        self.overflow = None
        self.h = []
        self.nv = []
        self.base = 0
        self.fresh = False
        self.partial = None

    def clear(self, base=0):
        self.records = None
        self.overflow = None
        self.h = []
        self.nv = []
        self.base = base
        self.fresh = False
        self.partial = None

    @property
    def received(self):
        return len(self.h)

    def readable_records(self):
        """Records of the beats received so far, for tones that trail a set still arriving."""
        if self.records is not None:
            return self.records
        if self.partial is None or self.partial[0] != self.received:
            records, _ = qr_unit.qr(np.array(self.h), np.array(self.nv))
            self.partial = (self.received, records)
        return self.partial[1]


class Block:
    """Transaction-level model of the whole detector."""

    def __init__(self, k_best=K_BEST):
        self.k_best = k_best
        self.ru_ram = [[None] * (2 * RU_ENTRIES), [None] * (2 * RU_ENTRIES)]
        self.reset()

    # reset keeps ram contents, as the hardware does
    def reset(self):
        # beats still given at a reset are emptied from the slice or taken and discarded while the port flushes
        pending = self.apriori_left() if getattr(self, "apriori_pairing", None) is not None else 0
        self.banks = [Bank(), Bank()]
        self.active_bank = 0
        self.target_bank = None
        self.ru_valid = [False, False]
        self.active_ru = 0
        self.shadow = {"gain": RESET_GAIN, "clip": RESET_CLIP, "deadline": 0, "apriori": 0}
        self.active = dict(self.shadow)
        self.commit_pending = False
        self.irq_status = 0
        self.irq_enable = 0
        self.counters = [0] * N_COUNTERS
        self.last_counters = [0] * N_COUNTERS
        self.symbol_deadlines = []
        self.in_symbol = False
        self.tone_index = 0
        self.symbol_count = None
        self.symbol_phase = 0
        self.symbol_slope = 0
        self.ru_pointer = 0
        self.symbol_ppdu = False
        self.collecting = False
        self.channel_beats = 0
        self.held_discard = None
        self.release_beat = None
        self.pair0_missing = False
        self.beat_needs = []
        self.dropping = False
        self.events = []
        self.apriori_pairing = AprioriPairing()
        self.apriori_needs = []
        self.apriori_given = 0
        self.apriori_port_numbers = []
        self.current_ppdu = 0
        self.symbol_tag = (0, 0)
        self.cut_in = False
        self.cut_not_above = False
        self.starts_earlier = False
        self.apriori_event = False

        # flushing, and the zero bytes that last until the first ppdu start after the flush. The ppdu field 0
        # that reset leaves is taken as no flushed ppdu, so its heads stay (flush_current).
        self.flushing = True
        self.flush_ppdu = True
        self.flush_current = False
        self.flush_unsettled = pending > 0
        self.apriori_discarded = 0
        self.expect_time_out = False
        self.timeouts = []
        self.flush_epoch = 0
        self.given_epoch = 0

    # events
    def _count(self, counter, flag=None, events=1):
        self.counters[counter] = min(self.counters[counter] + events, 0xFFFFFFFF)
        if flag is not None:
            self.irq_status |= 1 << flag

    def _restart(self, counters):
        for k in counters:
            self.last_counters[k] = self.counters[k]
            self.counters[k] = 0

    @property
    def irq(self):
        return bool(self.irq_status & self.irq_enable & ~TIMING_FLAGS)

    def status(self):
        return (
            self.banks[0].state
            | (self.banks[1].state << 4)
            | (self.active_bank << 8)
            | (self.active_ru << 9)
            | (int(self.commit_pending) << 10)
            | (int(self.flushing) << STATUS_FLUSHING)
        )

    # apb
    def write(self, address, data, strobe=0xF):
        """Returns PSLVERR."""
        address &= 0xFFC
        mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
        data &= 0xFFFFFFFF
        if address >= A_RU_WINDOW:
            if strobe != 0xF or self.commit_pending:
                return True
            shadow = 1 - self.active_ru
            word = (address - A_RU_WINDOW) >> 2
            shift = 32 * (word & 1)
            self.ru_ram[shadow][word] = ru_held(data << shift) >> shift
            return False
        if address == A_CTRL:
            if data & mask & CTRL_COMMIT:
                if self.commit_pending:
                    return True
                self.commit_pending = True
            if data & mask & CTRL_AP_ARM:
                self._arm()
            return False
        if address == A_IRQ_STATUS:
            self.irq_status &= ~(data & mask & IRQ_BITS)
            return False
        if address == A_IRQ_ENABLE:
            self.irq_enable = (self.irq_enable & ~mask | data & mask) & IRQ_BITS
            return False
        if address in (A_GAIN, A_CLIP, A_DEADLINE, A_APRIORI):
            if self.commit_pending:
                return True
            name, width = {A_GAIN: ("gain", 0xFFFF), A_CLIP: ("clip", 0x7F), A_DEADLINE: ("deadline", 0xFFFF),
                           A_APRIORI: ("apriori", APRIORI_BITS)}[address]
            self.shadow[name] = (self.shadow[name] & ~mask | data & mask) & width
            return False
        if self._read_only(address):
            return False
        return True

    def _read_only(self, address):
        return address in (A_ID, A_STATUS, A_LATENCY) or A_COUNT <= address <= A_COUNT + 4 * (N_COUNTERS - 1) or A_LAST_COUNT <= address <= A_LAST_COUNT + 4 * (N_COUNTERS - 1)

    def read(self, address):
        """Returns (data, PSLVERR). Data is None where the model cannot know it."""
        address &= 0xFFC
        if address >= A_RU_WINDOW:
            return self.ru_ram[1 - self.active_ru][(address - A_RU_WINDOW) >> 2], False
        if A_COUNT <= address <= A_COUNT + 4 * (N_COUNTERS - 1):
            return self.counters[(address - A_COUNT) >> 2], False
        if A_LAST_COUNT <= address <= A_LAST_COUNT + 4 * (N_COUNTERS - 1):
            return self.last_counters[(address - A_LAST_COUNT) >> 2], False
        value = {
            A_ID: BLOCK_ID,
            A_CTRL: int(self.commit_pending),
            A_STATUS: self.status(),
            A_IRQ_STATUS: self.irq_status,
            A_IRQ_ENABLE: self.irq_enable,
            A_LATENCY: LATENCY | CHAINS_CODE << 16,
            A_GAIN: self.shadow["gain"],
            A_CLIP: self.shadow["clip"],
            A_DEADLINE: self.shadow["deadline"],
            A_APRIORI: self.shadow["apriori"],
        }.get(address)
        if value is None:
            return 0, True
        return value, False

    def read_mask(self, address):
        """Bits of a read that the model predicts."""
        return 0xFFFFFFFF & ~timing_bits(address)

    # a priori port, beats in the order the port takes them
    def apriori(self, beats, waits=True):
        """waits: the beats are presented only once the data before them are taken. Beats given while the port
        flushes are taken and discarded, and must all be taken before the AP_ARM write that ends the flush
        (apriori_settled). Beats that do not wait may be presented as soon as the beats before them, so they
        must not follow a flush or an arming that came after those beats."""
        if not waits and self.given_epoch != self.flush_epoch:
            raise ModelError("a priori beats that do not wait for the data follow beats given before the port began or "
                             "ended a flush, so timing decides whether they are discarded")
        self.given_epoch = self.flush_epoch
        first = self.apriori_given
        self.apriori_given += len(beats)
        if self.flushing:
            self.apriori_discarded += len(beats)
            self.flush_unsettled = self.flush_unsettled or len(beats) > 0
            return
        self.apriori_pairing.give(beats, self.current_ppdu, waits)
        self.apriori_port_numbers.extend(range(first, self.apriori_given))

    def apriori_port_needs(self):
        """apriori_needs with each beat numbered as the port takes it, discarded beats included."""
        return [self.apriori_port_numbers[needed] if needed >= 0 else needed for needed in self.apriori_needs]

    def apriori_settled(self):
        """Every a priori beat given so far has been taken, which the next command waits for."""
        self.flush_unsettled = False

    def time_out(self):
        """The next data beat that would wait on an empty slice that does not decide it times out."""
        self.expect_time_out = True

    def _arm(self):
        if not self.flushing:
            return
        if self.flush_unsettled:
            raise ModelError("a priori beats given while the port flushes may still be presented when the AP_ARM write "
                             "completes, so timing decides where the flush ends")
        self.flushing = False
        self.flush_epoch += 1
        self.events.append(("armed", None))

    def _flush(self):
        self.flushing = True
        self.flush_ppdu = True
        self.flush_current = True
        self.flush_epoch += 1
        self.irq_status |= 1 << IRQ_AP_TIMEOUT

    @property
    def apriori_wait_limit(self):
        return wait_limit((self.active["apriori"] >> AP_WAIT_SHIFT) & ((1 << AP_WAIT_W) - 1))

    @property
    def apriori_enable(self):
        return bool(self.active["apriori"] & AP_ENABLE)

    @property
    def apriori_enable_term(self):
        return self.apriori_enable or self.commit_pending and bool(self.shadow["apriori"] & AP_ENABLE)

    def apriori_left(self):
        """A priori beats that no data beat will ever take, once the heads that the slice drops by itself are
        dropped: those of PPDUs earlier than the current one, and those below the next tone of an open symbol
        that needs an a priori beat."""
        self.apriori_pairing.drop_earlier_ppdu(self.current_ppdu, self.flush_current)
        if self.in_symbol and self.apriori_enable and not self.cut_not_above and not self.flush_ppdu:
            self.apriori_pairing.drop_below(self.symbol_tag + (self.tone_index + 1,))
        return self.apriori_pairing.waiting

    @property
    def apriori_gain(self):
        return self.active["apriori"] >> AP_GAIN_SHIFT

    # channel port; a set may arrive over several calls
    def channel(self, beats):
        for index in range(len(beats)):
            number = self.channel_beats
            self.channel_beats += 1
            first, last = bool(beats.first[index]), bool(beats.last[index])
            discarded = False
            counted = False
            if first:
                if self.collecting:
                    self._discard()
                    discarded = True
                if self.held_discard is not None:
                    counted = True
                    self.held_discard = None
                self._claim(number)
                self.collecting = True
            elif not self.collecting:
                continue
            bank = self.banks[self.target_bank]
            bank.h.append(beats.h[index])
            bank.nv.append(beats.nv[index])
            bank.fresh = True
            count = bank.received
            if last and count < N_TONE:
                self._discard()
                discarded = True
            elif count == N_TONE:
                if last:
                    self._complete()
                else:
                    self._discard()
                    discarded = True

            # a beat that ends the old set and its own counts one framing error, also when the first is counted
            # at the head before a held claim
            if discarded and not counted:
                self._count(C_FRAMING, IRQ_FRAMING)

    def hold_discard(self):
        """The next channel beat is a first beat that reaches the channel slice's head while a data beat waits
        for the set in progress. That set is discarded now, and the claim follows once the data beat is
        accepted, so call this before the data and give the first beat to channel() after it."""
        if self.collecting:
            self._discard()
            self._count(C_FRAMING, IRQ_FRAMING)
            self.held_discard = self.channel_beats
            self.release_beat = self.channel_beats

    def settle(self):
        """Enough cycles have passed for every received record to be written."""
        for bank in self.banks:
            bank.fresh = False

    def _claim(self, number):
        self.target_bank = 1 - self.active_bank
        self.banks[self.target_bank].state = WRITING
        self.banks[self.target_bank].clear(number)

    def _discard(self):
        bank = self.banks[self.target_bank]
        bank.state = INVALID
        bank.clear()
        self.collecting = False
        self.events.append(("channel_discard", self.target_bank))

    def _complete(self):
        bank = self.banks[self.target_bank]
        records, overflow = qr_unit.qr(np.array(bank.h), np.array(bank.nv))
        bank.records = records
        bank.overflow = overflow
        bank.fresh = False
        bank.state = ACTIVE if bank.state == ACTIVE_WRITING else READY
        self.collecting = False
        self._count(C_SETS)
        if overflow.any():
            self._count(C_SATURATIONS, IRQ_SATURATION, int(overflow.sum()))
        self.events.append(("channel_set", self.target_bank))

    # data port
    def _swap(self):
        other = 1 - self.active_bank
        if self.banks[other].state in (WRITING, READY):
            self.banks[self.active_bank].state = INVALID
            self.banks[self.active_bank].clear()
            self.active_bank = other
            self.banks[other].state = ACTIVE_WRITING if self.banks[other].state == WRITING else ACTIVE
            self._count(C_SWAPS)
            self.events.append(("swap", other))
            return True
        self.events.append(("missing_channel", None))
        return False

    def _ppdu_start(self):
        self._restart(INPUT_COUNTERS)
        if self.commit_pending:
            self.active = dict(self.shadow)
            self.active_ru = 1 - self.active_ru
            self.ru_valid[self.active_ru] = True
            self.commit_pending = False
            self.events.append(("commit", self.active_ru))
        self.symbol_count = 0

    def _ru_entry(self, n):
        low = self.ru_ram[self.active_ru][2 * n]
        high = self.ru_ram[self.active_ru][2 * n + 1]
        if low is None or high is None:
            raise ModelError(f"the RU walk reads entry {n}, which was never written")
        return ru_fields(low | (high << 32))

    def data(self, beats):
        """Accepts data beats and returns the LLR beats they produce, in order."""
        tags = []
        for index in range(len(beats)):
            start = bool(beats.start[index])
            framing = False
            missing = False
            inside = self.in_symbol
            if start:
                ppdu_start = bool(beats.mark[index] and beats.ppdu[index])
                if ppdu_start:
                    self._ppdu_start()
                    self.flush_ppdu = self.flushing
                    self.flush_current = self.flushing
                else:
                    self.symbol_count = 0 if self.symbol_count is None else (self.symbol_count + 1) & SYMBOL_MASK

                # the tag fields of the symbol; a cut-in symbol whose fields are not above the cut symbol's
                # (a start bit set by mistake, or a lower symbol) takes no beat
                tag_fields = (int(beats.ppdu_number[index]), int(beats.symbol_number[index]))
                self.cut_in = self.in_symbol
                self.cut_not_above = self.in_symbol and tag_order(tag_fields + (0,), self.symbol_tag + (0,)) <= 0
                self.starts_earlier = not self.in_symbol and tag_order((tag_fields[0], 0, 0),
                                                                       (self.current_ppdu, 0, 0)) < 0
                self.symbol_tag = tag_fields
                self.current_ppdu = tag_fields[0]
                self.apriori_pairing.current = self.current_ppdu
                self.apriori_pairing.drop_earlier_ppdu(self.current_ppdu, self.flush_current)
                self.apriori_event = False
                if self.in_symbol:
                    framing = True
                    self.events.append(("framing", "start inside a symbol"))
                self.in_symbol = True
                self.tone_index = 0
                self.symbol_phase = int(beats.phase[index])
                self.symbol_slope = int(beats.slope[index])
                self._count(C_SYMBOLS)
                if beats.mark[index]:
                    missing = not self._swap()
                self.pair0_missing = not self._pair0_readable(inside)
                self.symbol_deadlines.append(self.active["deadline"])
                self.ru_pointer = 0
                self.symbol_ppdu = ppdu_start
            elif not self.in_symbol:
                self.beat_needs.append(-1)
                self.apriori_needs.append(-1)
                continue
            else:
                self.tone_index += 1
            tone = self.tone_index
            last = bool(beats.last[index])
            if last and tone != N_TONE - 1:
                framing = True
                self.events.append(("framing", "early tlast"))
            elif not last and tone == N_TONE - 1:
                framing = True
                self.events.append(("framing", "missing tlast"))
            out_last = last or tone == N_TONE - 1
            pair_tag = self.symbol_tag + (tone,)
            blind = self.cut_in and (tone == 0 or self.cut_not_above)
            if out_last:
                self.in_symbol = False
            tag = self._tag(beats, index, tone, start, out_last)
            tag["pair_tag"] = pair_tag
            tag["ap_source"] = -1
            tags.append(tag)

            # the enable of a ppdu-start beat is the one its commit has just made active; tone 0 of a cut-in
            # symbol, and every tone of one cut in by mistake, take zero bytes without looking at the slice
            apriori_error = False
            needed = -1
            if self.apriori_enable:
                values = None
                if not blind and not self.flush_ppdu:
                    if start and self.starts_earlier:
                        raise ModelError(f"the start beat of tag {pair_tag} belongs to a PPDU earlier than the current "
                                         f"one, so the slice drops its own heads while it waits")
                    time_out = self.expect_time_out
                    if time_out and not self.apriori_wait_limit:
                        raise ModelError(f"the data beat of tag {pair_tag} is expected to time out, but AP_WAIT 0 sets "
                                         f"no wait limit")
                    values, needed = self.apriori_pairing.decide(pair_tag, time_out)
                    if needed == TIMED_OUT:
                        self.timeouts.append((len(self.apriori_needs), self.apriori_wait_limit))
                        self.events.append(("apriori_timeout", pair_tag))
                        self.expect_time_out = False
                        self._flush()
                        needed = -1
                if values is not None:
                    tag["ap_llr"] = values
                    tag["ap_source"] = needed
                else:
                    apriori_error = not self.apriori_event
                    self.apriori_event = True
            self.apriori_needs.append(needed)
            tag["ap_gain"] = self.apriori_gain
            if self.release_beat is not None:
                tag["needs"] = max(tag["needs"], self.release_beat)
                self.release_beat = None
            self.beat_needs.append(tag["needs"])

            # one event per beat and counter
            if framing:
                self._count(C_FRAMING, IRQ_FRAMING)
            if missing or tag["bank"] is None:
                self._count(C_MISSING, IRQ_MISSING)
            if apriori_error:
                self._count(C_APRIORI, IRQ_APRIORI)
                self.events.append(("apriori_framing", pair_tag))
        return self._detect(beats, tags)

    def _tag(self, beats, index, tone, start, out_last):
        tag = {
            "beat": index,
            "tone": tone,
            "symbol": self.symbol_count,
            "ppdu": start and self.symbol_ppdu,
            "last": out_last,
            "skip": bool(beats.skip[index]),
            "phase": self.symbol_phase,
            "slope": self.symbol_slope,
            "gain": self.active["gain"],
            "clip": self.active["clip"],
            "tuser_mask": TUSER_ALL,
        }

        # ru walk
        if self.ru_valid[self.active_ru]:
            entry = self._ru_entry(self.ru_pointer)
            if not entry["last"] and self.ru_pointer != RU_ENTRIES - 1:
                following = self._ru_entry(self.ru_pointer + 1)
                if tone >= following["first_tone"]:
                    self.ru_pointer += 1
                    entry = following
            tag.update(ru_index=self.ru_pointer, users=entry["users"], modulation=entry["modulation"], streams=entry["streams"], active=entry["active"])
        else:
            tag.update(ru_index=0, users=[0] * N_STREAM, modulation=[0] * N_STREAM, streams=1, active=False)

        # channel; the odd tone of a pair whose even tone had no read has no channel either
        bank = self.banks[self.active_bank]
        tag["bank"] = None
        tag["needs"] = -1
        if bank.state in (ACTIVE, ACTIVE_WRITING) and not (self.pair0_missing and tone < 2):
            needed = tone | 1
            if bank.records is None and needed >= bank.received:
                raise ModelError(f"tone {tone} waits for channel beat {needed} of a set with {bank.received} beats so far")
            tag["bank"] = self.active_bank
            tag["records"] = bank.readable_records()
            tag["needs"] = bank.base + needed
        return tag

    def _pair0_readable(self, inside):
        """A start beat takes pair 0 of its bank as it stands at acceptance. Between symbols the port waits for
        it, inside a symbol the beat is taken at once and, if the pair is not written, goes without channel."""
        bank = self.banks[self.active_bank]
        if bank.state not in (ACTIVE, ACTIVE_WRITING) or bank.records is not None:
            return True
        if not inside:
            if bank.received < 2:
                raise ModelError("a start beat would wait for pair 0 of a set whose second beat comes later")
            return True
        if bank.received < 2 or bank.fresh and bank.received <= FRESH_LIMIT:
            return False
        if bank.fresh:
            raise ModelError(f"whether pair 0 of a set of {bank.received} beats is written depends on timing")
        return True

    def _detect(self, beats, tags):
        count = len(tags)
        out = LlrBeats(count)
        if not count:
            return out
        lane_valid = np.zeros((count, N_STREAM), dtype=bool)
        for n, tag in enumerate(tags):
            out.tone[n] = tag["tone"]
            out.symbol[n] = tag["symbol"]
            out.users[n] = tag["users"]
            out.ru_index[n] = tag["ru_index"]
            out.ppdu[n] = tag["ppdu"]
            out.no_channel[n] = tag["bank"] is None
            out.last[n] = tag["last"]
            out.tuser_mask[n] = tag["tuser_mask"]
            if tag["active"] and not tag["skip"]:
                lane_valid[n, : tag["streams"]] = True
        out.lane_valid = lane_valid

        # gather each tone's record from its bank
        records = Records.empty(count)
        groups = {}
        for n, tag in enumerate(tags):
            if tag["bank"] is not None:
                groups.setdefault(id(tag["records"]), (tag["records"], []))[1].append(n)
        for source, rows in groups.values():
            rows = np.array(rows)
            tones = out.tone[rows]
            part = source.take(tones)
            for name in Records.FIELDS:
                getattr(records, name)[rows] = getattr(part, name)

        beat_index = np.array([tag["beat"] for tag in tags])
        ap_llr = np.zeros((count, N_STREAM, LANE_LLR), dtype=np.int64)
        for n, tag in enumerate(tags):
            if "ap_llr" in tag:
                ap_llr[n] = tag["ap_llr"]
        ap_gain = np.array([tag["ap_gain"] for tag in tags], dtype=np.int64)
        out.ap_llr = ap_llr
        out.ap_gain = ap_gain
        out.pair_tag = np.array([tag["pair_tag"] for tag in tags], dtype=np.int64).reshape(count, 3)
        out.ap_source = np.array([tag["ap_source"] for tag in tags], dtype=np.int64)
        arguments = (
            records,
            beats.y[beat_index],
            [tag["phase"] for tag in tags],
            [tag["slope"] for tag in tags],
            out.tone,
            [tag["modulation"] for tag in tags],
            [tag["streams"] for tag in tags],
            [tag["gain"] for tag in tags],
            [tag["clip"] for tag in tags],
            lane_valid,
            out.no_channel,
        )
        if APRIORI_CORE:
            job = detect_unit.ToneJob(*arguments, ap_llr=ap_llr, ap_gain=ap_gain)
        elif ap_llr.any():
            raise ModelError("the detection core takes no a priori bytes yet")
        else:
            job = detect_unit.ToneJob(*arguments)
        result = detect_unit.detect(job, self.k_best)
        out.llr = result.llr
        out.keep = result.keep
        out.saturated = result.saturated
        out.clipped = result.clipped
        out.unsorted = result.unsorted
        self.last_detect = result

        # output-side counters in beat order
        for n in range(count):
            if out.ppdu[n]:
                self._restart(OUTPUT_COUNTERS)
            self._count(C_TONES)
            if out.saturated[n]:
                self._count(C_SATURATIONS, IRQ_SATURATION)
            if out.clipped[n]:
                self._count(C_CLIPS)
        return out
