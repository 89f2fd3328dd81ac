# Common test flows

import numpy as np

from iol_model import fixed
from iol_model.config import Profile

from . import regs
from .expect import COUNTER_NAMES, Expectation
from .frames import LLRS_PER_BEAT, llr_codes, sym_frame
from .scoreboard import Scoreboard, keep_for, llr_frames


async def program(env, index, profile):
    """Write a profile and read it back."""
    word = profile.word()
    await env.regs.write(regs.profile_address(index), word)
    await env.regs.check(regs.profile_address(index), word, f"PROFILE[{index}]")


def beat_count(symbols, profile):
    return -(-len(symbols) * profile.bits // LLRS_PER_BEAT)


def split_output(env, beats, jobs):
    """Cut output beats into the frames of jobs and check the framing of each.

    Returns the valid LLR codes of each frame. The framing rules checked here
    are those of the LLR stream: ceil(N*m/32) beats, tlast on the last one
    only, tkeep by the count of valid LLRs, tuser the profile index, and
    zeros beyond the last valid LLR.
    """
    width = env.llr_width
    frames, tail = llr_frames(beats, width)
    assert not tail, f"{len(tail)} LLR beats after the last tlast"
    produced = [job for job in jobs if job[2]]
    assert len(frames) == len(produced), f"{len(frames)} output frames, expected {len(produced)}"
    results = []
    for number, (frame, (index, profile, symbols)) in enumerate(zip(frames, produced)):
        count = len(symbols) * profile.bits
        assert len(frame) == beat_count(symbols, profile), (
            f"frame {number}: {len(frame)} beats for {count} LLRs"
        )
        codes = []
        for position, beat in enumerate(frame):
            valid = min(LLRS_PER_BEAT, count - LLRS_PER_BEAT * position)
            assert beat.user == index, f"frame {number} beat {position}: tuser {beat.user}, expected {index}"
            assert beat.keep == keep_for(valid, width), (
                f"frame {number} beat {position}: tkeep 0x{beat.keep:x} for {valid} LLRs"
            )
            values = llr_codes(beat.data, width)
            assert all(value == 0 for value in values[valid:]), (
                f"frame {number} beat {position}: nonzero LLR beyond the last valid one"
            )
            codes += values[:valid]
        results.append(np.array(codes, dtype=np.int64).reshape(len(symbols), profile.bits))
    return results


async def run_jobs(env, jobs, **frame_options):
    """Send one frame per job (profile index, Profile, symbols) and return the codes per frame."""
    start = len(env.llr_beats)
    frames = [
        sym_frame(env.rng, symbols, index, env.lanes, **frame_options) for index, _, symbols in jobs
    ]
    env.send(frames)
    await env.wait_inputs()
    expected = sum(beat_count(symbols, profile) for _, profile, symbols in jobs)
    await env.wait_llr_beats(start + expected)
    return split_output(env, env.llr_beats[start:], jobs)


def model_codes(profile, symbols, llr_width=8, priors=None, table=None):
    z_i, z_q, w = (np.array(column, dtype=np.int64) for column in zip(*symbols))
    return fixed.demap(profile, z_i, z_q, w, priors=priors, table=table, llr_width=llr_width).code


def compare_codes(env, got, want, what):
    """Assert bit-exact equality and log the first differences."""
    got = np.asarray(got)
    want = np.asarray(want)
    assert got.shape == want.shape, f"{what}: shape {got.shape}, expected {want.shape}"
    wrong = np.argwhere(got != want)
    for symbol, bit in wrong[:8]:
        env.log.error(
            "%s: symbol %d bit %d code %d, model %d", what, symbol, bit, got[symbol, bit], want[symbol, bit]
        )
    assert wrong.size == 0, f"{what}: {len(wrong)} of {got.size} LLRs differ from the model"
    env.log.info("%s: %d LLRs match the model", what, got.size)


def square(order, **fields):
    return Profile(order=order, **fields)


async def score(env, start_cycle=0, registers=True, stall=None):
    """Wait for the traffic to drain and check every output beat against the stream model.

    start_cycle is the cycle of the last reset: the model starts from reset
    values there, and only beats after it are compared. With registers set,
    STATUS, the counters and irq are checked too.
    """
    await (env.wait_inputs(stall) if stall else env.wait_inputs())
    expectation = Expectation(env, start_cycle)
    expectation.run()
    first = next(
        (number for number, beat in enumerate(env.llr_beats) if beat.cycle >= start_cycle),
        len(env.llr_beats),
    )
    wanted = first + expectation.beat_count()
    try:
        await (env.wait_llr_beats(wanted, stall) if stall else env.wait_llr_beats(wanted))
    except AssertionError:
        # Show how far the output matched before it stopped
        board = Scoreboard(env.log, env.llr_width)
        seen = env.llr_beats[first:]
        board.compare(seen, expectation.beats()[: len(seen)])
        env.log.error(
            "stall: %d of %d beats, %d mismatches before the stall, ports %s",
            len(seen),
            expectation.beat_count(),
            len(board.errors),
            env.port_state(),
        )
        raise
    board = Scoreboard(env.log, env.llr_width)
    board.compare(env.llr_beats[first:], expectation.beats())
    board.check(f"scoreboard ({len(expectation.results)} frames)")
    if registers:
        await check_registers(env, expectation)
    return expectation


async def check_registers(env, expectation):
    """STATUS, the three counters and irq against the model."""
    status = await env.regs.read(regs.STATUS)
    assert status == expectation.status, (
        f"STATUS 0x{status:02x}, model 0x{expectation.status:02x}"
    )
    for address, name in COUNTER_NAMES.items():
        value = await env.regs.read(address)
        assert value == expectation.counters[name], (
            f"{name} {value}, model {expectation.counters[name]}"
        )
    enable = await env.regs.read(regs.IRQ_ENABLE)
    irq = bool(int(env.dut.irq.value))
    assert irq == bool(status & enable), f"irq {int(irq)} with STATUS 0x{status:02x}, IRQ_ENABLE 0x{enable:02x}"
    env.log.info(
        "registers: STATUS 0x%02x, %s match the model",
        status,
        ", ".join(f"{name} {expectation.counters[name]}" for name in COUNTER_NAMES.values()),
    )


def check_before_reset(env, reset_cycle):
    """Every beat sent before a reset matches the model over the frames accepted before it."""
    expectation = Expectation(env, 0)
    expectation.run(end_cycle=reset_cycle)
    if not expectation.truncated:
        last_whole = expectation.frames[-1].beats[-1].cycle if expectation.frames else -1
        open_beats = [beat for beat in env.sym_beats if last_whole < beat.cycle < reset_cycle]
        if open_beats:
            try:
                expectation.run_open(open_beats)
            except RuntimeError:
                expectation.truncated = True
    observed = [beat for beat in env.llr_beats if beat.cycle < reset_cycle]
    expected = expectation.beats()
    if expectation.truncated:
        # The frame waiting for priors is not modelled, so only the beats before it are compared
        observed = observed[: len(expected)]
    board = Scoreboard(env.log, env.llr_width)
    board.compare(observed, expected[: len(observed)], "before reset, ")
    assert len(observed) <= len(expected), (
        f"{len(observed)} beats before the reset, only {len(expected)} possible"
    )
    board.check(f"before reset ({len(observed)} of {len(expected)} beats sent)")


async def load_table(env, bank, codes):
    """Write table entries (M, 2) into a bank, I word then Q word."""
    for entry, (in_phase, quadrature) in enumerate(codes.tolist()):
        await env.regs.write(regs.table_address(bank, entry), regs.table_word(in_phase))
        await env.regs.write(regs.table_address(bank, entry, True), regs.table_word(quadrature))
    env.log.info("table: %d entries written to bank %d", len(codes), bank)


async def swap_idle(env, limit=64):
    """Request a swap with no frame in progress and wait until it has applied and the old bank is free.

    Returns the cycle of the request, from which new frames bind the new bank.
    """
    before = await env.regs.read(regs.BANK)
    cycle = await env.regs.write(regs.SWAP, regs.SWAP_REQUEST)
    for _ in range(limit):
        bank = await env.regs.read(regs.BANK)
        if not bank & regs.BANK_PENDING:
            break
    else:
        raise AssertionError(f"BANK.PENDING still set {limit} reads after an idle swap")
    active = (before & regs.BANK_ACTIVE) ^ 1
    assert bank == active | regs.BANK_VALID, f"BANK 0x{bank:02x} after an idle swap from 0x{before:02x}"
    swap = await env.regs.read(regs.SWAP)
    assert not swap & regs.SWAP_REQUEST, f"SWAP 0x{swap:08x}, REQUEST still pending after the swap applied"
    return cycle


async def install_table(env, codes):
    """Load the inactive bank and swap it in while idle. Returns the swap cycle."""
    active = (await env.regs.read(regs.BANK)) & regs.BANK_ACTIVE
    await load_table(env, active ^ 1, codes)
    return await swap_idle(env)
