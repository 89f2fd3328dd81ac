# Register map, profile checks and access errors

import cocotb

from iol_model.config import Profile, profile_readback, profile_word_legal, reset_profile
from iol_model.regs import TABLE_BANK_STRIDE, TABLE_ENTRY_STRIDE

from tb import regs
from tb.env import TopEnv

RESET_VALUES = {
    regs.ID: regs.ID_VALUE,
    regs.SWAP: 0,
    regs.BANK: 0,
    regs.STATUS: 0,
    regs.IRQ_ENABLE: 0,
    regs.LLR_COUNT: 0,
    regs.SAT_COUNT: 0,
    regs.FRAME_COUNT: 0,
}

# Profile bits that decide legality: ORDER, TABLE, SHIFT_IN and SHIFT_OUT
DECIDING_FIELDS = [(0, 4), (4, 1), (12, 3), (16, 3)]
FREE_BITS = (1 << 8) | (1 << 9) | (1 << 10)


def deciding_words():
    total = sum(width for _, width in DECIDING_FIELDS)
    for value in range(1 << total):
        word = 0
        for shift, width in DECIDING_FIELDS:
            word |= (value & ((1 << width) - 1)) << shift
            value >>= width
        yield word


async def sweep_profiles(env, bank_valid, table_only=False):
    """Write every combination of the deciding fields and check PSLVERR and the read-back."""
    current = [await env.regs.read(regs.profile_address(index)) for index in range(regs.PROFILES)]
    accepted = refused = 0
    for number, word in enumerate(deciding_words()):
        if table_only and not word & (1 << 4):
            continue
        index = number % regs.PROFILES
        written = word | (env.rng.getrandbits(32) & FREE_BITS)
        # Unused bits are set at random, because they must be ignored.
        written |= env.rng.getrandbits(32) & ~Profile.decode(0xFFFFFFFF).word() & 0xFFFFFFFF
        legal = profile_word_legal(env.cfg, written, bank_valid)
        address = regs.profile_address(index)
        await env.regs.write(address, written, error=not legal)
        if legal:
            current[index] = profile_readback(written)
            accepted += 1
        else:
            refused += 1
        await env.regs.check(address, current[index], f"PROFILE[{index}] after 0x{written:08x}")
        if number % 512 == 511:
            env.log.info("profiles: %d words written", number + 1)
    env.log.info("profiles: %d accepted, %d refused with PSLVERR", accepted, refused)
    return accepted, refused


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value, and CONFIG the build."""
    env = TopEnv(dut)
    await env.start()
    for address, value in RESET_VALUES.items():
        await env.regs.check(address, value)
    await env.regs.check(regs.CONFIG, env.cfg.config_word(), "CONFIG")
    for index in range(regs.PROFILES):
        await env.regs.check(regs.profile_address(index), reset_profile(env.cfg).word(), f"PROFILE[{index}]")
    env.log.info("registers: reset values checked")


@cocotb.test()
async def profile_values(dut):
    """Every combination of the deciding profile fields before any swap (design review R6)."""
    env = TopEnv(dut)
    await env.start()
    accepted, refused = await sweep_profiles(env, bank_valid=False)
    assert accepted and refused


@cocotb.test()
async def profile_values_after_swap(dut):
    """Table profiles become legal once a swap has applied."""
    env = TopEnv(dut)
    await env.start()
    await env.regs.write(regs.SWAP, regs.SWAP_REQUEST)
    for _ in range(64):
        bank = await env.regs.read(regs.BANK)
        if bank & regs.BANK_VALID and not bank & regs.BANK_PENDING:
            break
    await env.regs.check(regs.BANK, regs.BANK_ACTIVE | regs.BANK_VALID, "BANK after an idle swap")
    accepted, refused = await sweep_profiles(env, bank_valid=True, table_only=True)
    assert accepted and refused


@cocotb.test()
async def access_errors(dut):
    """Unmapped, unaligned, read-only and partial-strobe accesses get PSLVERR and change nothing."""
    env = TopEnv(dut)
    await env.start()
    profile = Profile(order=6, max_log=True, shift_out=-1).word()
    await env.regs.write(regs.profile_address(3), profile)
    await env.regs.write(regs.IRQ_ENABLE, 0x15)

    unmapped = [0x018, 0x01C, 0x02C, 0x030, 0x03C, 0x060, 0x064, 0x100, 0x7FC, 0x800, 0xFFC]
    unmapped += [4 * env.rng.randrange(0x18, 0x400) for _ in range(16)]
    for address in unmapped:
        await env.regs.read(address, error=True)
        await env.regs.write(address, env.rng.getrandbits(32), error=True)
    env.log.info("errors: %d unmapped addresses refused", len(unmapped))

    targets = [regs.ID, regs.SWAP, regs.IRQ_ENABLE, regs.LLR_COUNT, regs.profile_address(3)]
    targets += [regs.table_address(1, 5), regs.table_address(0, 200, True)]
    for address in targets:
        for offset in (1, 2, 3):
            await env.regs.read(address + offset, error=True)
            await env.regs.write(address + offset, 0xFFFFFFFF, error=True)
    env.log.info("errors: unaligned accesses refused")

    for address in (regs.ID, regs.CONFIG, regs.BANK):
        before = await env.regs.read(address)
        await env.regs.write(address, ~before, error=True)
        await env.regs.check(address, before, f"read-only 0x{address:03x}")
    env.log.info("errors: read-only writes refused")

    legal = Profile(order=2, shift_out=1).word()
    for strobe in range(15):
        await env.regs.write(regs.profile_address(3), legal, strobe=strobe, error=True)
        await env.regs.write(regs.IRQ_ENABLE, 0x0A, strobe=strobe, error=True)
        await env.regs.write(regs.table_address(1, 7), 0x12345, strobe=strobe, error=True)
    await env.regs.check(regs.profile_address(3), profile, "PROFILE[3] after partial strobes")
    await env.regs.check(regs.IRQ_ENABLE, 0x15, "IRQ_ENABLE after partial strobes")
    env.log.info("errors: partial strobes refused")

    # SWAP with REQUEST clear only sets MATCH and PROFILE, without error
    match_only = regs.SWAP_MATCH | (5 << regs.SWAP_PROFILE_SHIFT)
    await env.regs.write(regs.SWAP, match_only)
    await env.regs.check(regs.SWAP, match_only, "SWAP after a write without REQUEST")
    await env.regs.write(regs.SWAP, 0)
    await env.regs.check(regs.BANK, 0, "BANK after a write without REQUEST")

    # STATUS has no bit to clear, so a write of ones leaves it at zero
    await env.regs.write(regs.STATUS, 0xFFFFFFFF)
    await env.regs.check(regs.STATUS, 0, "STATUS")
    assert not int(dut.irq.value), "irq high with STATUS at zero"


@cocotb.test()
async def table_access(dut):
    """Table words of the inactive bank store 22 bits and read back sign-extended.

    After reset bank 0 is active, so its writes are refused and its words
    stay as they were. Entries from TableDepth up to the end of each bank's
    window are unmapped.
    """
    env = TopEnv(dut)
    await env.start()
    depth = env.cfg.table_depth
    entries = env.rng.sample(range(depth), min(24, depth)) + [0, depth - 1]
    written = {}
    for entry in entries:
        for quadrature in (False, True):
            word = env.rng.getrandbits(32)
            address = regs.table_address(1, entry, quadrature)
            await env.regs.write(address, word)
            written[address] = regs.sign_extend(word, 22) & 0xFFFFFFFF
    for address, value in written.items():
        await env.regs.check(address, value, f"table word 0x{address:04x}")
    env.log.info("table: %d words of bank 1 read back", len(written))

    for entry in entries[:8]:
        address = regs.table_address(0, entry)
        before = await env.regs.read(address)
        await env.regs.write(address, ~before, error=True)
        await env.regs.check(address, before, f"active bank word 0x{address:04x}")
    env.log.info("table: writes to the active bank refused")

    # Entries beyond the build's depth
    window = TABLE_BANK_STRIDE // TABLE_ENTRY_STRIDE
    if depth < window:
        beyond = [depth, window - 1] + env.rng.sample(range(depth, window), min(8, window - depth))
        for entry in beyond:
            for bank in (0, 1):
                for quadrature in (False, True):
                    address = regs.table_address(bank, entry, quadrature)
                    await env.regs.read(address, error=True)
                    await env.regs.write(address, env.rng.getrandbits(32), error=True)
        for entry in entries[:4]:
            address = regs.table_address(1, entry)
            await env.regs.check(address, written[address], f"table word 0x{address:04x} after unmapped writes")
        env.log.info("table: %d entries from %d up refused in both banks", len(beyond), depth)
