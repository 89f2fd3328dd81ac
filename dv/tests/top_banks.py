# Table banks and swaps

import cocotb
import numpy as np

from iol_model.config import Profile, reset_profile
from iol_model.constellations import named, quantize_table, table_points

from tb import regs
from tb.env import TopEnv
from tb.flows import install_table, load_table, program, score, swap_idle
from tb.frames import sym_frame
from tb.stimulus import channel_symbols

BASES = ("16psk", "16qam")


def perturbed(rng, name, spread=3000):
    """A 16-point table made distinct per round by small offsets."""
    codes = quantize_table(named(name))
    return codes + np.array([[rng.randint(-spread, spread) for _ in range(2)] for _ in range(len(codes))])


def traffic(env, codes, count, users=(0, 1), sizes=(1, 8)):
    frames = []
    for _ in range(count):
        symbols = channel_symbols(env.rng, table_points(codes), env.rng.randint(*sizes))
        frames.append(sym_frame(env.rng, symbols, env.rng.choice(users), env.lanes))
    return frames


async def table_write_checked(env, bank, entry, quadrature, value):
    """A table write whose PSLVERR must agree with BANK read just before and just after it.

    With PENDING set in both reads the write must be refused. With PENDING
    clear in both, the same ACTIVE, and the target neither active nor busy
    in both, it must be accepted. Otherwise either outcome is allowed.
    """
    before = await env.regs.read(regs.BANK)
    await env.regs.master.write(regs.table_address(bank, entry, quadrature), regs.table_word(value))
    refused = bool(int(env.dut.pslverr.value))
    after = await env.regs.read(regs.BANK)
    busy = regs.BANK_BUSY1 if bank else regs.BANK_BUSY0
    if before & after & regs.BANK_PENDING:
        assert refused, f"table write accepted with BANK 0x{before:02x} before and 0x{after:02x} after"
    free = (
        not (before | after) & (regs.BANK_PENDING | busy)
        and (before & regs.BANK_ACTIVE) == (after & regs.BANK_ACTIVE)
        and (before & regs.BANK_ACTIVE) != bank
    )
    if free:
        assert not refused, f"table write refused with BANK 0x{before:02x} before and 0x{after:02x} after"
    if (before & regs.BANK_ACTIVE) == (after & regs.BANK_ACTIVE) == bank:
        assert refused, f"write to the active bank {bank} accepted"
    return refused


async def request_checked(env, value):
    before = await env.regs.read(regs.BANK)
    await env.regs.master.write(regs.SWAP, value)
    refused = bool(int(env.dut.pslverr.value))
    after = await env.regs.read(regs.BANK)
    if before & after & regs.BANK_PENDING:
        assert refused, f"swap request accepted with BANK 0x{before:02x} and 0x{after:02x}"
    if not (before | after) & regs.BANK_PENDING:
        assert not refused, f"swap request refused with no swap pending (BANK 0x{before:02x})"
    return refused


@cocotb.test()
async def swap_races(dut):
    """Table writes and swap requests race frame starts, and every frame uses the bank it bound (R5)."""
    env = TopEnv(dut)
    await env.start()
    rng = env.rng
    codes = perturbed(rng, BASES[0])
    await install_table(env, codes)
    for index in (0, 1):
        await program(env, index, Profile(order=4, table=True, max_log=bool(index)))
    env.backpressure(sym=0.2, llr=0.3)

    counts = {"accepted": 0, "refused": 0, "requests": 0, "racing refused": 0, "requests refused": 0}
    for round_number in range(8):
        env.send(traffic(env, codes, 30, sizes=(1, 8) if round_number % 2 else (20, 60)))
        await env.clocks(rng.randint(0, 30))
        active = (await env.regs.read(regs.BANK)) & regs.BANK_ACTIVE
        codes = perturbed(rng, BASES[round_number % 2])
        # Writes into the inactive bank, some racing the frames that start meanwhile
        for entry in range(16):
            for quadrature in (False, True):
                refused = await table_write_checked(env, active ^ 1, entry, quadrature, codes[entry][int(quadrature)])
                counts["refused" if refused else "accepted"] += 1
        # A write to the active bank is always refused
        refused = await table_write_checked(env, active, rng.randrange(16), False, 0)
        assert refused
        refused = await request_checked(env, regs.SWAP_REQUEST)
        counts["requests"] += not refused
        # Writes and a second request right after the request, while frames run
        for _ in range(4):
            bank = rng.randrange(2)
            refused = await table_write_checked(env, bank, rng.randrange(16), rng.random() < 0.5, rng.getrandbits(22))
            counts["racing refused"] += refused
        refused = await request_checked(env, regs.SWAP_REQUEST)
        counts["requests refused"] += refused
        counts["requests"] += not refused
        env.log.info("banks: round %d, %s", round_number, counts)
        await env.wait_inputs()
    await score(env)
    assert counts["accepted"] and counts["requests"] and counts["racing refused"]


@cocotb.test()
async def match_swap(dut):
    """A MATCH swap applies only at a frame start of the named profile."""
    env = TopEnv(dut)
    await env.start()
    rng = env.rng
    first = perturbed(rng, "16psk")
    second = perturbed(rng, "16qam")
    await install_table(env, first)
    for index in range(4):
        await program(env, index, Profile(order=4, table=True))
    await load_table(env, 0, second)
    env.backpressure(sym=0.2, llr=0.2)

    # Frames of profiles 0 and 1 only, then one of profile 3 takes the swap
    env.send(traffic(env, first, 10, users=(0, 1)))
    await env.clocks(20)
    await env.regs.write(regs.SWAP, regs.SWAP_REQUEST | regs.SWAP_MATCH | (3 << regs.SWAP_PROFILE_SHIFT))
    swap = await env.regs.read(regs.SWAP)
    assert swap & regs.SWAP_REQUEST, f"SWAP 0x{swap:08x}, REQUEST not pending while the MATCH swap waits"
    await env.wait_inputs()
    await env.clocks(50)
    bank = await env.regs.read(regs.BANK)
    expected = regs.BANK_ACTIVE | regs.BANK_PENDING | regs.BANK_VALID
    assert bank == expected, f"BANK 0x{bank:02x} before the matching frame, expected 0x{expected:02x}"
    # While the swap waits, requests and table writes are refused
    await env.regs.write(regs.SWAP, regs.SWAP_REQUEST, error=True)
    await env.regs.write(regs.table_address(0, 3), 0x1234, error=True)
    await env.regs.write(regs.table_address(1, 3, True), 0x1234, error=True)
    env.send(traffic(env, first, 6, users=(0, 1, 2)) + traffic(env, second, 1, users=(3,)) + traffic(env, second, 8))
    await score(env)
    for _ in range(64):
        bank = await env.regs.read(regs.BANK)
        if not bank & regs.BANK_PENDING:
            break
    assert bank == regs.BANK_VALID, f"BANK 0x{bank:02x} after the MATCH swap applied"
    env.log.info("match: swap applied at the profile 3 frame")


@cocotb.test()
async def table_refused_after_reset(dut):
    """A reset clears VALID, so table profiles are refused until the next swap."""
    env = TopEnv(dut)
    await env.start()
    await env.regs.write(regs.profile_address(0), Profile(order=3, table=True).word(), error=True)
    await install_table(env, quantize_table(named("8psk")))
    await program(env, 0, Profile(order=3, table=True))
    await env.reset()
    await env.regs.check(regs.BANK, 0, "BANK after reset")
    await env.regs.check(regs.profile_address(0), reset_profile(env.cfg).word(), "PROFILE[0] after reset")
    await env.regs.write(regs.profile_address(0), Profile(order=3, table=True).word(), error=True)
    await env.regs.write(regs.profile_address(1), Profile(order=1, table=True).word(), error=True)
    await swap_idle(env)
    await program(env, 0, Profile(order=3, table=True))
    env.log.info("banks: table profiles refused after reset until a swap")
