# Register map and APB access

from cocotbext.apb import ApbBus, ApbMaster

from iol_model.regs import (  # noqa: F401
    BANK,
    CONFIG,
    FRAME_COUNT,
    ID,
    ID_VALUE,
    IRQ_ENABLE,
    LLR_COUNT,
    SAT_COUNT,
    STATUS,
    SWAP,
    profile_address,
    table_address,
)

PROFILES = 8

# STATUS bits
EMPTY_FRAME = 1 << 0
PRIOR_SHORT = 1 << 1
PRIOR_LONG = 1 << 2
LLR_SATURATED = 1 << 3

# SWAP and BANK fields
SWAP_REQUEST = 1 << 0
SWAP_MATCH = 1 << 4
SWAP_PROFILE_SHIFT = 8
BANK_ACTIVE = 1 << 0
BANK_PENDING = 1 << 1
BANK_BUSY0 = 1 << 2
BANK_BUSY1 = 1 << 3
BANK_VALID = 1 << 4


def table_word(value):
    return int(value) & 0x3FFFFF


def sign_extend(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Registers:
    """APB accesses through cocotbext-apb.

    The master leaves PSLVERR alone, and each access compares it here with
    the caller's expectation, right after the access phase, while the bus
    still holds the response. A write returns the cycle in which it
    completed, so that a test can tell which frames saw it.
    """

    def __init__(self, dut, clock, seed, cycle):
        self.dut = dut
        self.master = ApbMaster(ApbBus.from_entity(dut), clock, timeout_max=2000, seednum=seed)
        self.master.return_int = True
        self.master.pslverr_present = False
        self.cycle = cycle

    def _response(self, kind, address, error):
        got = bool(int(self.dut.pslverr.value))
        assert got == error, (
            f"{kind} of 0x{address:04x}: PSLVERR {int(got)}, expected {int(error)}"
        )

    async def read(self, address, error=False):
        value = await self.master.read(address)
        self._response("read", address, error)
        if error:
            assert value == 0, f"read of 0x{address:04x} with PSLVERR returned 0x{value:08x}, not 0"
        return value

    async def write(self, address, value, strobe=0xF, error=False):
        await self.master.write(address, int(value) & 0xFFFFFFFF, strb=strobe)
        self._response("write", address, error)
        return self.cycle()

    async def check(self, address, expected, what=None):
        value = await self.read(address)
        name = what or f"0x{address:04x}"
        assert value == expected, f"{name} reads 0x{value:08x}, expected 0x{expected:08x}"
        return value
