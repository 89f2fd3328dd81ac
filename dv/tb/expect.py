# Expected outputs from the stream model

from dataclasses import dataclass

from iol_model import regs as model_regs
from iol_model import stream

from .regs import SWAP_MATCH, sign_extend

COUNTER_NAMES = {
    model_regs.LLR_COUNT: "LLR_COUNT",
    model_regs.SAT_COUNT: "SAT_COUNT",
    model_regs.FRAME_COUNT: "FRAME_COUNT",
}


@dataclass
class Frame:
    """A symbol frame as the ports accepted it."""

    beats: list
    first_cycle: int


def accepted_frames(env, start_cycle=0):
    """Whole frames accepted from start_cycle on, and the beats of an open frame."""
    frames = []
    current = []
    for beat in env.sym_beats:
        if beat.cycle < start_cycle:
            continue
        current.append(beat)
        if beat.last:
            frames.append(Frame(current, current[0].cycle))
            current = []
    return frames, current


def _symbol_beats(beats):
    return [stream.SymbolBeat(beat.data, beat.keep, beat.last, beat.user) for beat in beats]


class Expectation:
    """Runs the stream model over what the ports accepted since a given cycle.

    Register writes are applied in cycle order before each frame that starts
    after them, so a frame binds the profile and table that were in place
    when its first beat was accepted (a write completing in the same cycle
    is not seen, as the specification states).
    """

    def __init__(self, env, start_cycle=0, cfg=None):
        self.env = env
        self.cfg = env.cfg if cfg is None else cfg
        self.start_cycle = start_cycle
        self.model = stream.StreamModel(self.cfg)
        self.results = []
        self.frames = []
        self.truncated = False

    def _apply_write(self, address, data, strobe):
        model = self.model
        where = model_regs.decode(address, self.cfg)
        if where is None or strobe != 0xF:
            return
        kind, detail = where
        if kind == "profile":
            model.write_profile(detail, data)
        elif kind == "table":
            bank, entry, quadrature = detail
            model.banks[bank][entry, int(quadrature)] = sign_extend(data, 22)
        elif detail == model_regs.STATUS:
            model.write_status(data)
        elif detail in COUNTER_NAMES:
            model.clear_counter(COUNTER_NAMES[detail])

    def run(self, end_cycle=None):
        """Model every whole frame accepted in [start_cycle, end_cycle)."""
        env = self.env
        model = self.model
        frames, _ = accepted_frames(env, self.start_cycle)
        if end_cycle is not None:
            frames = [frame for frame in frames if frame.beats[-1].cycle < end_cycle]
        priors = [
            stream.PriorBeat(beat.data, beat.keep, beat.last)
            for beat in env.prior_beats
            if beat.cycle >= self.start_cycle and (end_cycle is None or beat.cycle < end_cycle)
        ]
        model.push_priors(priors)
        # Register writes in the order in which they completed. A frame whose
        # first beat is taken after an accepted swap request binds the new
        # bank, or with MATCH the first such frame of the matching profile does.
        events = [write for write in env.apb_writes if write[0] >= self.start_cycle and not write[4]]
        match = None
        for frame in frames:
            while events and events[0][0] < frame.first_cycle:
                _, address, data, strobe, _ = events.pop(0)
                if address == model_regs.SWAP and strobe == 0xF and data & 1:
                    if data & SWAP_MATCH:
                        match = (data >> 8) & 0x7
                    else:
                        model.swap()
                else:
                    self._apply_write(address, data, strobe)
            if match is not None and frame.beats[0].user == match:
                model.swap()
                match = None
            try:
                result = model.frame(_symbol_beats(frame.beats))
            except RuntimeError:
                # Before a reset, a frame can lack priors that never arrived
                if end_cycle is None:
                    raise
                self.truncated = True
                break
            self.results.append(result)
            self.frames.append(frame)
        for _, address, data, strobe, _ in events:
            if address != model_regs.SWAP:
                self._apply_write(address, data, strobe)
        return self.results

    def run_open(self, beats):
        """Model a frame cut short by a reset as if its last accepted beat had tlast.

        Its expected beats then hold every LLR that the design could have sent
        before the reset. The final beat loses tlast, because the real frame
        never ended.
        """
        closed = _symbol_beats(beats)
        closed[-1].tlast = True
        result = self.model.frame(closed)
        if result.beats:
            result.beats[-1].tlast = False
        self.results.append(result)
        return result

    def beats(self):
        return [
            (beat.tdata, beat.tkeep, beat.tlast, beat.tuser)
            for beat in stream.output_beats(self.results)
        ]

    def beat_count(self):
        return sum(len(result.beats) for result in self.results)

    @property
    def status(self):
        return self.model.status

    @property
    def counters(self):
        return self.model.counters
