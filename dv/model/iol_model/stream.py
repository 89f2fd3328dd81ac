"""Frame-level model of the ports"""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import fixed
from .config import DEFAULT_CFG, Profile, profile_word_legal, reset_profile

LANE_BITS = 64
LANE_BYTES = 8
PRIOR_BYTES = 32
SLOT_LLRS = 32
COUNTER_MAX = (1 << 32) - 1

EMPTY_FRAME = 0
PRIOR_SHORT = 1
PRIOR_LONG = 2
LLR_SATURATED = 3
ORDER_ERROR = 4
STATUS_NAMES = {
    EMPTY_FRAME: "EMPTY_FRAME",
    PRIOR_SHORT: "PRIOR_SHORT",
    PRIOR_LONG: "PRIOR_LONG",
    LLR_SATURATED: "LLR_SATURATED",
    ORDER_ERROR: "ORDER_ERROR",
}


@dataclass
class SymbolBeat:
    tdata: int
    tkeep: int
    tlast: bool = False
    tuser: int = 0


@dataclass
class PriorBeat:
    tdata: int
    tkeep: int
    tlast: bool = False


@dataclass
class LlrBeat:
    codes: list
    count: int
    tkeep: int
    tlast: bool
    tuser: int
    llr_width: int

    @property
    def tdata(self):
        mask = (1 << self.llr_width) - 1
        return sum((code & mask) << (i * self.llr_width) for i, code in enumerate(self.codes))


@dataclass
class FrameResult:
    profile_index: int
    profile: Profile
    symbols: int
    beats: list = field(default_factory=list)
    events: list = field(default_factory=list)
    codes: np.ndarray = None
    saturated: int = 0


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def lane_word(z_i, z_q, w):
    """One 64-bit lane from the input codes."""
    return (z_i & 0xFFFF) | (z_q & 0xFFFF) << 16 | (w & 0xFFFFF) << 32


def symbol_beat(lanes, lane_count, tlast=False, tuser=0):
    """A beat from lane tuples (z_i, z_q, w) or None for an empty lane."""
    if len(lanes) > lane_count:
        raise ValueError("more lanes than the build has")
    tdata = 0
    tkeep = 0
    for n, lane in enumerate(lanes):
        if lane is None:
            continue
        tdata |= lane_word(*lane) << (LANE_BITS * n)
        tkeep |= 0xFF << (LANE_BYTES * n)
    return SymbolBeat(tdata, tkeep, tlast, tuser)


def symbol_beats(symbols, lane_count, tuser=0, lanes_per_beat=None):
    """Pack symbols (N x (z_i, z_q, w)) into full beats, tlast on the last one."""
    lanes_per_beat = lanes_per_beat or lane_count
    beats = []
    for start in range(0, len(symbols), lanes_per_beat):
        chunk = [tuple(int(v) for v in s) for s in symbols[start : start + lanes_per_beat]]
        beats.append(symbol_beat(chunk, lane_count, False, tuser))
    if not beats:
        beats.append(SymbolBeat(0, 0, False, tuser))
    beats[-1].tlast = True
    return beats


def prior_beats(codes, per_beat=PRIOR_BYTES):
    """Pack prior codes into beats from byte 0 up, tlast on the last one."""
    codes = [int(c) for c in np.asarray(codes).reshape(-1)]
    beats = []
    for start in range(0, len(codes), per_beat):
        chunk = codes[start : start + per_beat]
        tdata = sum((c & 0xFF) << (8 * i) for i, c in enumerate(chunk))
        beats.append(PriorBeat(tdata, (1 << len(chunk)) - 1, False))
    if not beats:
        beats.append(PriorBeat(0, 0, False))
    beats[-1].tlast = True
    return beats


def decode_lanes(beat, lane_count):
    """Valid lanes of a beat as (z_i, z_q, w) in lane order."""
    out = []
    for n in range(lane_count):
        if (beat.tkeep >> (LANE_BYTES * n)) & 0xFF != 0xFF:
            continue
        word = beat.tdata >> (LANE_BITS * n)
        out.append((_signed(word, 16), _signed(word >> 16, 16), (word >> 32) & 0xFFFFF))
    return out


def decode_priors(beat):
    """Valid prior codes of a beat. tkeep must be contiguous from byte 0."""
    keep = beat.tkeep & ((1 << PRIOR_BYTES) - 1)
    count = keep.bit_length()
    if keep != (1 << count) - 1:
        raise ValueError("prior tkeep must be contiguous from byte 0")
    return [_signed(beat.tdata >> (8 * j), 8) for j in range(count)]


def llr_beats(codes, profile_index, llr_width):
    """Pack a frame's codes into output beats of 32."""
    codes = [int(c) for c in np.asarray(codes).reshape(-1)]
    beats = []
    for start in range(0, len(codes), SLOT_LLRS):
        chunk = codes[start : start + SLOT_LLRS]
        count = len(chunk)
        keep = 0
        for byte in range(4 * llr_width):
            if 8 * byte < count * llr_width:
                keep |= 1 << byte
        padded = chunk + [0] * (SLOT_LLRS - count)
        beats.append(LlrBeat(padded, count, keep, False, profile_index, llr_width))
    if beats:
        beats[-1].tlast = True
    return beats


class StreamModel:
    """Expected outputs, status and counters of a sequence of frames."""

    def __init__(self, cfg=DEFAULT_CFG):
        self.cfg = cfg
        self.profiles = [reset_profile(cfg)] * cfg.profiles
        self.banks = [np.zeros((cfg.table_depth, 2), dtype=np.int64) for _ in range(2)]
        self.active = 0
        self.bank_valid = False
        self.status = 0
        self.counters = {"LLR_COUNT": 0, "SAT_COUNT": 0, "FRAME_COUNT": 0}
        self.priors = deque()

    # Registers

    def write_profile(self, index, word):
        """Apply a PROFILE write. Returns False when it gets PSLVERR."""
        if not 0 <= index < self.cfg.profiles:
            return False
        if not profile_word_legal(self.cfg, word, self.bank_valid):
            return False
        self.profiles[index] = Profile.decode(word)
        return True

    def read_profile(self, index):
        return self.profiles[index].word()

    def set_profile(self, index, profile):
        if not self.write_profile(index, profile.word()):
            raise ValueError(f"profile {profile} is refused")

    def load_bank(self, bank, codes):
        codes = np.asarray(codes, dtype=np.int64)
        self.banks[bank][: codes.shape[0]] = codes

    def swap(self):
        """A swap that has applied: the other bank becomes active."""
        self.active ^= 1
        self.bank_valid = True

    def write_status(self, value):
        self.status &= ~value

    def clear_counter(self, name):
        self.counters[name] = 0

    def _event(self, result, bit):
        result.events.append(STATUS_NAMES[bit])
        self.status |= 1 << bit

    def _count(self, name, amount):
        self.counters[name] = min(COUNTER_MAX, self.counters[name] + amount)

    # Prior stream

    def push_priors(self, beats):
        self.priors.extend(beats)

    def _next_prior_beat(self):
        if not self.priors:
            raise RuntimeError("the prior stream ran out inside a prior frame")
        return self.priors.popleft()

    def _discard_priors(self):
        # Drop prior beats through the next tlast
        while True:
            if self._next_prior_beat().tlast:
                return

    def _take_priors(self, needed, result):
        """Consume one prior frame for a frame that needs `needed` priors."""
        codes = []
        if needed == 0:
            # Treat any prior of an empty frame as too long
            while True:
                beat = self._next_prior_beat()
                if decode_priors(beat):
                    self._event(result, PRIOR_LONG)
                    if not beat.tlast:
                        self._discard_priors()
                    return codes
                if beat.tlast:
                    return codes

        while True:
            beat = self._next_prior_beat()
            values = decode_priors(beat)
            room = needed - len(codes)
            codes.extend(values[:room])
            if len(codes) < needed:
                if beat.tlast:
                    self._event(result, PRIOR_SHORT)
                    return codes + [0] * (needed - len(codes))
                continue

            # Check what follows the frame's last prior
            if len(values) > room:
                self._event(result, PRIOR_LONG)
                if not beat.tlast:
                    self._discard_priors()
                return codes
            if beat.tlast:
                return codes
            while True:
                following = self._next_prior_beat()
                if decode_priors(following):
                    self._event(result, PRIOR_LONG)
                    if not following.tlast:
                        self._discard_priors()
                    return codes
                if following.tlast:
                    return codes

    # Frames

    def frame(self, beats, bank=None):
        """Process one symbol frame: its beats up to and including tlast."""
        if not beats or not beats[-1].tlast or any(b.tlast for b in beats[:-1]):
            raise ValueError("a frame is a run of beats ending with exactly one tlast")
        index = beats[0].tuser & (self.cfg.profiles - 1)
        profile = self.profiles[index]
        symbols = [lane for beat in beats for lane in decode_lanes(beat, self.cfg.lanes)]
        result = FrameResult(index, profile, len(symbols))
        bits = profile.order
        needed = len(symbols) * bits

        priors = None
        if profile.iterative:
            priors = np.array(self._take_priors(needed, result), dtype=np.int64)

        if not symbols:
            self._event(result, EMPTY_FRAME)
            result.codes = np.zeros((0, bits), dtype=np.int64)
            return result

        table = None
        if profile.table:
            table = self.banks[self.active if bank is None else bank]
        values = np.array(symbols, dtype=np.int64)
        demapped = fixed.demap(
            profile,
            values[:, 0],
            values[:, 1],
            values[:, 2],
            None if priors is None else priors.reshape(len(symbols), bits),
            table,
            self.cfg.llr_width,
        )
        result.codes = demapped.code
        result.saturated = int(np.count_nonzero(demapped.saturated))
        result.beats = llr_beats(demapped.code, index, self.cfg.llr_width)
        if result.saturated:
            self._event(result, LLR_SATURATED)
        self._count("LLR_COUNT", needed)
        self._count("SAT_COUNT", result.saturated)
        self._count("FRAME_COUNT", 1)
        return result

    def run(self, beats, priors=(), banks=None):
        """Process a symbol stream of whole frames. banks gives the bank of each frame."""
        self.push_priors(priors)
        results = []
        current = []
        for beat in beats:
            current.append(beat)
            if beat.tlast:
                bank = None if banks is None else banks[len(results)]
                results.append(self.frame(current, bank))
                current = []
        if current:
            raise ValueError("the symbol stream ends inside a frame")
        return results


def output_beats(results):
    """All expected output beats of a list of frame results, in order."""
    return [beat for result in results for beat in result.beats]
