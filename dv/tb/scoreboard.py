# Output scoreboard

from .frames import LLRS_PER_BEAT, llr_codes


def llr_frames(beats, width):
    """Group output beats into frames at tlast, and return the beats after the last tlast apart."""
    frames = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat.last:
            frames.append(current)
            current = []
    return frames, current


def keep_for(count, width):
    """tkeep of a beat of count valid LLRs."""
    return sum(1 << byte for byte in range(LLRS_PER_BEAT * width // 8) if 8 * byte < count * width)


class Scoreboard:
    """Compares every output beat with the expected beats, in order."""

    def __init__(self, log, width, limit=12):
        self.log = log
        self.width = width
        self.limit = limit
        self.errors = []
        self.checked = 0

    def error(self, message):
        if len(self.errors) < self.limit:
            self.log.error("scoreboard: %s", message)
        self.errors.append(message)

    def compare(self, observed, expected, context=""):
        """observed: Beat list, expected: (data, keep, last, user) list."""
        frame = 0
        for index, (beat, want) in enumerate(zip(observed, expected)):
            data, keep, last, user = want
            where = f"{context}beat {index} (frame {frame}, cycle {beat.cycle})"
            if beat.data != data:
                got_codes = llr_codes(beat.data, self.width)
                want_codes = llr_codes(data, self.width)
                diffs = [
                    f"llr {position}: got {got_codes[position]}, expected {want_codes[position]}"
                    for position in range(LLRS_PER_BEAT)
                    if got_codes[position] != want_codes[position]
                ]
                self.error(f"{where} tdata differs at {len(diffs)} LLRs: " + "; ".join(diffs[:6]))
            if beat.keep != keep:
                self.error(f"{where} tkeep 0x{beat.keep:x}, expected 0x{keep:x}")
            if beat.last != last:
                self.error(f"{where} tlast {int(beat.last)}, expected {int(last)}")
            if beat.user != user:
                self.error(f"{where} tuser {beat.user}, expected {user}")
            if last:
                frame += 1
            self.checked += 1
        if len(observed) != len(expected):
            self.error(f"{context}{len(observed)} beats seen, {len(expected)} expected")
        return not self.errors

    def check(self, what="scoreboard"):
        assert not self.errors, f"{what}: {len(self.errors)} mismatches, first: {self.errors[0]}"
        self.log.info("%s: %d beats match the model", what, self.checked)
