"""Register map and access rules"""

from dataclasses import dataclass

from .config import DEFAULT_CFG, profile_word_legal, reset_profile

ID_VALUE = 0x494F4C01

ID = 0x000
CONFIG = 0x004
SWAP = 0x008
BANK = 0x00C
STATUS = 0x010
IRQ_ENABLE = 0x014
LLR_COUNT = 0x020
SAT_COUNT = 0x024
FRAME_COUNT = 0x028
PROFILE_BASE = 0x040
TABLE_BASE = 0x1000
TABLE_BANK_STRIDE = 0x800
TABLE_ENTRY_STRIDE = 8

TABLE_VALUE_BITS = 22
STATUS_BITS = 5

READ_ONLY = {ID: "ID", CONFIG: "CONFIG", BANK: "BANK"}
READ_WRITE = {
    SWAP: "SWAP",
    STATUS: "STATUS",
    IRQ_ENABLE: "IRQ_ENABLE",
    LLR_COUNT: "LLR_COUNT",
    SAT_COUNT: "SAT_COUNT",
    FRAME_COUNT: "FRAME_COUNT",
}


@dataclass
class BankState:
    active: int = 0
    pending: bool = False
    busy: tuple = (False, False)
    valid: bool = False

    def word(self):
        return (
            self.active
            | int(self.pending) << 1
            | int(self.busy[0]) << 2
            | int(self.busy[1]) << 3
            | int(self.valid) << 4
        )


def table_address(bank, entry, quadrature=False):
    return TABLE_BASE + TABLE_BANK_STRIDE * bank + TABLE_ENTRY_STRIDE * entry + 4 * quadrature


def profile_address(index):
    return PROFILE_BASE + 4 * index


def decode(address, cfg=DEFAULT_CFG):
    """(kind, detail) of a mapped address, or None when unmapped or unaligned."""
    if address % 4:
        return None
    if address in READ_ONLY or address in READ_WRITE:
        return ("register", address)
    if PROFILE_BASE <= address < PROFILE_BASE + 4 * cfg.profiles:
        return ("profile", (address - PROFILE_BASE) // 4)
    if TABLE_BASE <= address < TABLE_BASE + 2 * TABLE_BANK_STRIDE:
        offset = address - TABLE_BASE
        bank = offset // TABLE_BANK_STRIDE
        entry = (offset % TABLE_BANK_STRIDE) // TABLE_ENTRY_STRIDE
        if entry < cfg.table_depth:
            return ("table", (bank, entry, bool(offset % TABLE_ENTRY_STRIDE)))
    return None


def read_error(address, cfg=DEFAULT_CFG):
    """True when a read of address gets PSLVERR (and returns zero)."""
    return decode(address, cfg) is None


def write_error(address, data, strb=0xF, bank=None, cfg=DEFAULT_CFG):
    """True when a write gets PSLVERR and changes nothing."""
    bank = bank or BankState()
    where = decode(address, cfg)
    if where is None or strb != 0xF:
        return True
    kind, detail = where
    if kind == "register":
        if detail in READ_ONLY:
            return True
        return detail == SWAP and bool(data & 1) and bank.pending
    if kind == "profile":
        return not profile_word_legal(cfg, data, bank.valid)
    target = detail[0]
    return target == bank.active or bank.busy[target] or bank.pending


def reset_value(address, cfg=DEFAULT_CFG):
    """Value read after reset, None for table words, which are not reset."""
    where = decode(address, cfg)
    if where is None:
        return 0
    kind, detail = where
    if kind == "profile":
        return reset_profile(cfg).word()
    if kind == "table":
        return None
    if detail == ID:
        return ID_VALUE
    if detail == CONFIG:
        return cfg.config_word()
    return 0


def table_readback(data):
    """A table word as read back: bits 21:0 sign-extended to 32 bits."""
    value = data & ((1 << TABLE_VALUE_BITS) - 1)
    if value >> (TABLE_VALUE_BITS - 1):
        value -= 1 << TABLE_VALUE_BITS
    return value & 0xFFFFFFFF
