# Stream beats, frames and their builders

from dataclasses import dataclass, field

from cocotbext.axi import AxiStreamFrame

LANE_BYTES = 8
PRIOR_BYTES = 32
LLRS_PER_BEAT = 32
FULL_KEEP = 0xFF


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Lane:
    z_i: int
    z_q: int
    w: int
    keep: int = FULL_KEEP
    spare: int = 0

    @property
    def valid(self):
        return self.keep == FULL_KEEP

    @property
    def symbol(self):
        return (self.z_i, self.z_q, self.w)

    def word(self):
        return (
            (self.z_i & 0xFFFF)
            | (self.z_q & 0xFFFF) << 16
            | (self.w & 0xFFFFF) << 32
            | (self.spare & 0xFFF) << 52
        )


@dataclass
class SymBeat:
    lanes: list
    last: bool = False
    user: int = 0

    @property
    def symbols(self):
        return [lane.symbol for lane in self.lanes if lane.valid]


@dataclass
class SymFrame:
    beats: list

    @property
    def profile(self):
        return self.beats[0].user

    @property
    def symbols(self):
        return [symbol for beat in self.beats for symbol in beat.symbols]

    def axis(self):
        data = bytearray()
        keep = []
        user = []
        for beat in self.beats:
            for lane in beat.lanes:
                data += lane.word().to_bytes(LANE_BYTES, "little")
                keep += [(lane.keep >> bit) & 1 for bit in range(LANE_BYTES)]
                user += [beat.user] * LANE_BYTES
        assert self.beats[-1].last and not any(beat.last for beat in self.beats[:-1])
        return AxiStreamFrame(bytes(data), tkeep=keep, tuser=user)


@dataclass
class PriorBeat:
    codes: list
    last: bool = False
    junk: list = field(default_factory=list)


@dataclass
class PriorFrame:
    beats: list

    @property
    def codes(self):
        return [code for beat in self.beats for code in beat.codes]

    def axis(self):
        data = bytearray()
        keep = []
        for beat in self.beats:
            count = len(beat.codes)
            padding = list(beat.junk) + [0] * PRIOR_BYTES
            data += bytes(code & 0xFF for code in beat.codes)
            data += bytes(value & 0xFF for value in padding[: PRIOR_BYTES - count])
            keep += [1] * count + [0] * (PRIOR_BYTES - count)
        assert self.beats[-1].last and not any(beat.last for beat in self.beats[:-1])
        return AxiStreamFrame(bytes(data), tkeep=keep)


@dataclass
class Beat:
    """One handshake seen at a port."""

    cycle: int
    data: int
    keep: int
    last: bool
    user: int = 0


def llr_codes(data, width):
    return [signed(data >> (index * width), width) for index in range(LLRS_PER_BEAT)]


# Symbol and lane builders


def _valid_lane(rng, symbol):
    return Lane(*symbol, keep=FULL_KEEP, spare=rng.getrandbits(12))


def _empty_lane(rng, partial):
    keep = rng.randrange(1, FULL_KEEP) if partial else 0
    return Lane(
        signed(rng.getrandbits(16), 16),
        signed(rng.getrandbits(16), 16),
        rng.getrandbits(20),
        keep=keep,
        spare=rng.getrandbits(12),
    )


def _beat(rng, lanes, symbols, positions, partial_empty):
    lane_list = []
    queue = list(symbols)
    for index in range(lanes):
        if index in positions:
            lane_list.append(_valid_lane(rng, queue.pop(0)))
        else:
            lane_list.append(_empty_lane(rng, partial_empty and rng.random() < 0.5))
    return lane_list


def sym_frame(
    rng,
    symbols,
    profile,
    lanes,
    per_beat=None,
    mixed=False,
    empty_beats=0.0,
    empty_tail=False,
    spread=False,
    later_users=8,
):
    """Beats of one frame carrying the given symbols in order.

    per_beat fixes the number of valid lanes of every beat (the last one may
    hold fewer), mixed draws it per beat, spread places the valid lanes at
    random positions, empty_beats is the chance of an empty beat without
    tlast before each beat, and empty_tail ends the frame with an empty tlast
    beat. tuser of beats after the first is random below later_users,
    because it is ignored.
    """
    beats = []
    remaining = list(symbols)
    while remaining or not beats:
        if beats and rng.random() < empty_beats:
            beats.append(SymBeat(_beat(rng, lanes, [], set(), mixed), False, rng.randrange(later_users)))
        count = per_beat if per_beat else lanes
        if mixed:
            count = rng.randint(1, lanes)
        count = min(count, len(remaining))
        chosen = remaining[:count]
        remaining = remaining[count:]
        if spread or mixed:
            positions = set(rng.sample(range(lanes), count))
        else:
            positions = set(range(count))
        beats.append(SymBeat(_beat(rng, lanes, chosen, positions, mixed), False, rng.randrange(later_users)))
        if not symbols:
            break
    if empty_tail:
        beats.append(SymBeat(_beat(rng, lanes, [], set(), mixed), False, rng.randrange(later_users)))
    beats[0].user = profile
    beats[-1].last = True
    return SymFrame(beats)


def empty_sym_frame(rng, profile, lanes, beats=1):
    frame = [SymBeat(_beat(rng, lanes, [], set(), True), False, rng.randrange(8)) for _ in range(beats)]
    frame[0].user = profile
    frame[-1].last = True
    return SymFrame(frame)


def prior_frame(rng, codes, tail="normal", extra=0):
    """Prior beats for the given codes, 32 per beat from byte 0.

    tail is "normal" (tlast on the beat of the last code), "empty" (an empty
    tlast beat follows), "long" (extra codes after the last one) or "short"
    (the last extra codes are left out, extra of them).
    """
    codes = list(codes)
    if tail == "long":
        codes += [rng.randrange(-128, 128) for _ in range(extra)]
    elif tail == "short":
        codes = codes[: max(0, len(codes) - extra)]
    beats = []
    for start in range(0, len(codes), PRIOR_BYTES):
        chunk = codes[start : start + PRIOR_BYTES]
        beats.append(PriorBeat(chunk, False, [rng.getrandbits(8) for _ in range(PRIOR_BYTES)]))
    if tail == "empty" or not beats:
        beats.append(PriorBeat([], False, [rng.getrandbits(8) for _ in range(PRIOR_BYTES)]))
    beats[-1].last = True
    return PriorFrame(beats)


def random_pauses(rng, probability):
    """Endless pause pattern for the cocotbext-axi pause generators."""
    while True:
        yield rng.random() < probability
