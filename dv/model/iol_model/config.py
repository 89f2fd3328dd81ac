"""Build configuration and mode profiles"""

from dataclasses import dataclass

PROFILE_COUNT = 8


@dataclass(frozen=True)
class Cfg:
    lanes: int = 4
    max_qam_log2: int = 12
    table_depth: int = 256
    llr_width: int = 8
    profiles: int = PROFILE_COUNT

    @property
    def table_log2(self):
        return self.table_depth.bit_length() - 1

    @property
    def slices(self):
        return 2 * min(self.lanes * (1 << (self.max_qam_log2 // 2)), 64)

    @property
    def points(self):
        return min(self.lanes * min(self.table_depth, 64), 64)

    def config_word(self):
        return (
            (self.lanes & 0x7)
            | (self.max_qam_log2 & 0xF) << 4
            | (self.table_log2 & 0xF) << 8
            | (self.llr_width & 0xF) << 12
            | (self.profiles & 0xF) << 16
        )


DEFAULT_CFG = Cfg()


def _signed3(value):
    value &= 0x7
    return value - 8 if value & 0x4 else value


@dataclass(frozen=True)
class Profile:
    order: int = 12
    table: bool = False
    iterative: bool = False
    extrinsic: bool = False
    max_log: bool = False
    shift_in: int = 0
    shift_out: int = -2

    @property
    def bits(self):
        return self.order

    @property
    def passes(self):
        return 1 << (self.order - 6) if self.table and self.order > 6 else 1

    def word(self):
        return (
            (self.order & 0xF)
            | int(self.table) << 4
            | int(self.iterative) << 8
            | int(self.extrinsic) << 9
            | int(self.max_log) << 10
            | (self.shift_in & 0x7) << 12
            | (self.shift_out & 0x7) << 16
        )

    @classmethod
    def decode(cls, word):
        return cls(
            order=word & 0xF,
            table=bool(word >> 4 & 1),
            iterative=bool(word >> 8 & 1),
            extrinsic=bool(word >> 9 & 1),
            max_log=bool(word >> 10 & 1),
            shift_in=_signed3(word >> 12),
            shift_out=_signed3(word >> 16),
        )

    def slots(self, cfg=DEFAULT_CFG):
        """(S, P): symbols per issue slot and passes per symbol."""
        if self.table:
            return max(1, min(cfg.lanes, cfg.points >> self.order)), self.passes
        side = 1 << (self.order // 2)
        return min(cfg.lanes, cfg.slices // (2 * side)), 1


def reset_profile(cfg=DEFAULT_CFG):
    return Profile(order=cfg.max_qam_log2)


def profile_word_legal(cfg, word, bank_valid):
    """True when a PROFILE write of word is accepted (no PSLVERR)."""
    profile = Profile.decode(word)
    if profile.table:
        if profile.order == 0 or profile.order > cfg.table_log2 or not bank_valid:
            return False
    elif profile.order % 2 or profile.order < 2 or profile.order > cfg.max_qam_log2:
        return False
    return -3 <= profile.shift_in <= 1 and -3 <= profile.shift_out <= 1


def profile_readback(word):
    """What a PROFILE read returns after word was accepted."""
    return Profile.decode(word).word()
