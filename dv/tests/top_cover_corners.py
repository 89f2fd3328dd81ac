# Corner cases that random traffic reaches too rarely

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from iol_model.config import Profile
from iol_model.constellations import named, quantize_table, square_qam

from tb import builds, regs
from tb.env import TopEnv
from tb.expect import COUNTER_NAMES
from tb.flows import install_table, load_table, model_codes, program, score, split_output, square
from tb.frames import prior_frame, sym_frame
from tb.stimulus import W_MAX, channel_symbols, mixed_symbols


def first_beat_cycles(env):
    """Cycles in which a frame's first beat was accepted."""
    cycles = set()
    starting = True
    for beat in env.sym_beats:
        if starting:
            cycles.add(beat.cycle)
        starting = beat.last
    return cycles


def lane_count(beat, lanes):
    """Valid lanes of an accepted symbol beat."""
    return sum((beat.keep >> (8 * lane)) & 0xFF == 0xFF for lane in range(lanes))


async def pause_priors_after(env, count):
    """Pause the prior source once count more of its beats have been accepted.

    The handshake is sampled at the falling edge, so the pause is in place
    before the rising edge at which the source would offer the next beat.
    """
    dut = env.dut
    seen = 0
    while seen < count:
        await FallingEdge(dut.clk)
        if int(dut.s_axis_prior_tvalid.value) and int(dut.s_axis_prior_tready.value):
            seen += 1
    env.prior.pause = True


@cocotb.test()
async def output_stall_holds_every_credit(dut):
    """A stalled output fills the output buffer and then stops the input, and nothing is lost."""
    env = TopEnv(dut)
    await env.start()
    profile = square(4)
    await program(env, 0, profile)
    symbols = [mixed_symbols(env.rng, 4, count) for count in (300, 17, 260)]
    frames = [sym_frame(env.rng, frame, 0, env.lanes) for frame in symbols]
    offered = sum(len(frame.beats) for frame in frames)

    # Hold the output until the input has stopped
    env.llr.pause = True
    env.send(frames)
    taken = 0
    quiet = 0
    sym_ready_low = 0
    while quiet < 200:
        await env.clocks(1)
        if len(env.sym_beats) == taken:
            quiet += 1
        else:
            taken = len(env.sym_beats)
            quiet = 0
        sym_ready_low += not int(dut.s_axis_sym_tready.value)
    env.log.info(
        "stall: %d of %d symbol beats accepted with the output held, tready low in %d cycles",
        len(env.sym_beats),
        offered,
        sym_ready_low,
    )
    assert not env.llr_beats, "an LLR beat left while tready was low"
    assert int(dut.m_axis_llr_tvalid.value), "no LLR beat offered while the output was held"
    assert len(env.sym_beats) < offered, "every symbol beat was accepted, so the stall was not reached"
    assert sym_ready_low, "s_axis_sym_tready never fell while the output was held"

    # Release the output and check every beat
    env.llr.pause = False
    env.backpressure(llr=0.5)
    await score(env)


@cocotb.test()
async def status_clear_races_events(dut):
    """W1C writes of LLR_SATURATED while saturated LLRs are formed every cycle leave the bit set."""
    env = TopEnv(dut)
    await env.start()
    profile = square(4, shift_out=-3)
    await program(env, 0, profile)
    await env.regs.write(regs.IRQ_ENABLE, regs.LLR_SATURATED)
    points = square_qam(4)
    channel = channel_symbols(env.rng, points, 1600)
    symbols = [(z_i, z_q, W_MAX - env.rng.randrange(1 << 12)) for z_i, z_q, _ in channel]
    env.send([sym_frame(env.rng, symbols, 0, env.lanes)])

    # Clear the bit while the frame streams through
    writes = []
    while len(env.sym_beats) < len(symbols) // env.lanes - 40:
        await env.clocks(env.rng.randint(3, 30))
        writes.append(await env.regs.write(regs.STATUS, regs.LLR_SATURATED))
    last_write = writes[-1]
    expectation = await score(env, registers=False)

    # Symbols accepted after the last clear form their LLRs after it
    (got,) = split_output(env, env.llr_beats, [(0, profile, symbols)])
    later = sum(lane_count(beat, env.lanes) for beat in env.sym_beats if beat.cycle > last_write)
    saturated_later = np.count_nonzero(np.abs(got[len(symbols) - later :]) == builds.llr_limit(env.cfg))
    env.log.info(
        "status race: %d clears, the last in cycle %d, %d saturated LLRs formed after it",
        len(writes),
        last_write,
        saturated_later,
    )
    assert saturated_later, "no saturated LLR after the last clear, so the test proves nothing"
    await env.regs.check(regs.STATUS, regs.LLR_SATURATED, "STATUS after the racing clears")
    assert int(dut.irq.value), "irq low with LLR_SATURATED set and enabled"
    for address, name in COUNTER_NAMES.items():
        await env.regs.check(address, expectation.counters[name], name)

    # With the traffic drained a clear takes effect
    await env.regs.write(regs.STATUS, regs.LLR_SATURATED)
    await env.regs.check(regs.STATUS, 0, "STATUS after a clear with no event")
    await env.clocks(1)
    assert not int(dut.irq.value), "irq still high after STATUS was cleared"


@cocotb.test()
async def swap_request_at_frame_start(dut):
    """SWAP requests that land in the cycle of a frame start bind the old bank for that frame."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.1, llr=0.1)
    qam = quantize_table(named("16qam"))
    psk = quantize_table(named("16psk"))
    await install_table(env, qam)
    active = (await env.regs.read(regs.BANK)) & regs.BANK_ACTIVE
    await load_table(env, active ^ 1, psk)
    profile = Profile(order=4, table=True)
    await program(env, 0, profile)
    points = named("16qam")

    # One-beat frames, so that most accepted beats start a frame
    frames = [
        sym_frame(env.rng, channel_symbols(env.rng, points, env.rng.randint(1, env.lanes)), 0, env.lanes)
        for _ in range(600)
    ]
    env.send(frames)
    requests = []
    while not env.sym.idle():
        await env.clocks(env.rng.randint(0, 6))
        requests.append(await env.regs.write(regs.SWAP, regs.SWAP_REQUEST))
        while (await env.regs.read(regs.BANK)) & regs.BANK_PENDING:
            pass
    await score(env)

    starts = first_beat_cycles(env)
    races = [cycle for cycle in requests if cycle in starts]
    env.log.info("swap race: %d requests, %d in the cycle of a frame start", len(requests), len(races))
    assert races, "no swap request met a frame start, so the race was not exercised"


async def late_prior_tail(env, tail):
    """An iterative frame whose priors fill whole beats, with the rest of its prior frame sent late."""
    profile = square(4, iterative=True)
    await program(env, 0, profile)
    symbols = mixed_symbols(env.rng, 4, 16)
    codes = [env.rng.randint(-128, 127) for _ in range(len(symbols) * 4)]
    late = prior_frame(env.rng, codes, tail, 5)
    assert len(late.beats) == 3, "the late part must be a beat of its own"

    # Send the frame, but hold the prior beat after its last prior
    start = len(env.llr_beats)
    env.send([sym_frame(env.rng, symbols, 0, env.lanes)], [late])
    await pause_priors_after(env, 2)
    await env.wait_llr_beats(start + 2)
    await env.clocks(20)
    env.prior.pause = False

    # A normal iterative frame follows
    follow = mixed_symbols(env.rng, 4, 9)
    env.send([sym_frame(env.rng, follow, 0, env.lanes)], [prior_frame(env.rng, [3] * (len(follow) * 4))])
    expectation = await score(env)
    (got, _) = split_output(env, env.llr_beats[start:], [(0, profile, symbols), (0, profile, follow)])
    want = model_codes(profile, symbols, env.llr_width, priors=np.array(codes).reshape(len(symbols), 4))
    assert np.array_equal(got, want), "the frame's LLRs differ from the model with its own priors"
    return expectation


@cocotb.test()
async def late_prior_tails(dut):
    """A long tail or an empty tlast beat that arrives after the frame has ended."""
    env = TopEnv(dut)
    await env.start()
    expectation = await late_prior_tail(env, "long")
    assert expectation.status & regs.PRIOR_LONG, "the model raised no PRIOR_LONG for a late long tail"
    await env.regs.write(regs.STATUS, regs.PRIOR_LONG)
    expectation = await late_prior_tail(env, "empty")
    flagged = expectation.status & (regs.PRIOR_LONG | regs.PRIOR_SHORT)
    assert not flagged, "the model flagged a late empty tlast beat"
