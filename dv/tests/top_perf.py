# Rate and latency measured at the ports

import cocotb

from iol_model.config import Profile
from iol_model.constellations import named, psk, quantize_table, square_qam, table_points

from tb import builds
from tb.env import TopEnv
from tb.flows import install_table, program, score, square
from tb.frames import LLRS_PER_BEAT, prior_frame, sym_frame
from tb.scoreboard import llr_frames
from tb.stimulus import channel_symbols

LATENCY_LIMIT = 28
RATE_SYMBOLS = 4000


def table_codes(order):
    """A table of 2^order points for the rate runs, PSK below 64 points."""
    names = {6: "64apsk", 7: "128apsk", 8: "256apsk"}
    points = named(names[order]) if order in names else psk(1 << order)
    return quantize_table(points)


def symbol_slots(symbols, lanes, per_slot):
    """Issue slot of each symbol of a frame sent in full beats.

    A beat of n symbols takes ceil(n/S) slots of its own, because symbols of
    two beats never share a slot.
    """
    slots = []
    first = 0
    for start in range(0, symbols, lanes):
        count = min(lanes, symbols - start)
        slots += [first + position // per_slot for position in range(count)]
        first += -(-count // per_slot)
    return slots, first


def beat_cycles(symbols, bits, per_slot, passes, lanes, offset=0):
    """Issue cycle of the slot that completes each output beat, and the frame's slot count."""
    count = symbols * bits
    beats = -(-count // LLRS_PER_BEAT)
    slots, total = symbol_slots(symbols, lanes, per_slot)
    cycles = []
    for beat in range(beats):
        slot = slots[(min(LLRS_PER_BEAT * (beat + 1), count) - 1) // bits]
        cycles.append(offset + slot * passes + passes - 1)
    return cycles, total


async def measure_rate(env, index, profile, sizes, points, priors=False):
    """Send frames back to back without backpressure and compare the output span with the issue cycles."""
    per_slot, passes = profile.slots(env.cfg)
    sym_frames = []
    prior_frames = []
    expected = []
    offset = 0
    for size in sizes:
        symbols = channel_symbols(env.rng, points, size)
        sym_frames.append(sym_frame(env.rng, symbols, index, env.lanes))
        if priors:
            codes = [env.rng.randint(-60, 60) for _ in range(size * profile.bits)]
            prior_frames.append(prior_frame(env.rng, codes))
        cycles, slots = beat_cycles(size, profile.bits, per_slot, passes, env.lanes, offset)
        expected += cycles
        offset += slots * passes
    start = len(env.llr_beats)
    env.send(sym_frames, prior_frames)
    await score(env, registers=False)
    beats = env.llr_beats[start:]
    assert len(beats) == len(expected)
    span = beats[-1].cycle - beats[0].cycle
    wanted = expected[-1] - expected[0]
    env.log.info(
        "rate: %s order %d%s, %d symbols, S = %d, P = %d: %d beats over %d cycles, %d at full rate",
        "table" if profile.table else "square",
        profile.order,
        " with priors" if priors else "",
        sum(sizes),
        per_slot,
        passes,
        len(beats),
        span,
        wanted,
    )
    assert span == wanted, (
        f"order {profile.order}: output span {span} cycles, {wanted} at one issue per cycle"
    )


@cocotb.test()
async def square_rates(dut):
    """Two back-to-back 4,000-symbol frames per square order issue once per cycle."""
    env = TopEnv(dut)
    await env.start()
    for index, order in enumerate(builds.square_orders(env.cfg)):
        await program(env, index, square(order))
    for index, order in enumerate(builds.square_orders(env.cfg)):
        await measure_rate(env, index, square(order), (RATE_SYMBOLS, RATE_SYMBOLS), square_qam(order))


@cocotb.test()
async def square_rates_with_priors(dut):
    """The square rates hold with priors on every symbol."""
    env = TopEnv(dut)
    await env.start()
    for index, order in enumerate(builds.square_orders(env.cfg)):
        profile = square(order, iterative=True, extrinsic=bool(index % 2))
        await program(env, index, profile)
        await measure_rate(env, index, profile, (RATE_SYMBOLS,), square_qam(order), priors=True)


@cocotb.test()
async def table_rates(dut):
    """Table rates min(Lanes, Points/M), with two passes for 128 points and four for 256."""
    env = TopEnv(dut)
    await env.start()
    for order in builds.table_orders(env.cfg):
        codes = table_codes(order)
        await install_table(env, codes)
        profile = Profile(order=order, table=True, iterative=order in (4, 8))
        await program(env, 0, profile)
        await measure_rate(env, 0, profile, (RATE_SYMBOLS,), table_points(codes), priors=profile.iterative)


async def latency_of(env, index, profile, points, repeats=3):
    worst = 0
    for _ in range(repeats):
        await env.clocks(40)
        sym_start = len(env.sym_beats)
        llr_start = len(env.llr_beats)
        symbols = channel_symbols(env.rng, points, 1)
        env.send([sym_frame(env.rng, symbols, index, env.lanes)])
        await score(env, registers=False)
        frames, _ = llr_frames(env.llr_beats[llr_start:], env.llr_width)
        assert len(frames) == 1 and len(frames[0]) == 1
        worst = max(worst, frames[0][0].cycle - env.sym_beats[sym_start].cycle)
    return worst


@cocotb.test()
async def single_pass_latency(dut):
    """One-symbol frames in every single-pass mode, from the symbol handshake to the LLR handshake."""
    env = TopEnv(dut)
    await env.start()
    results = {}
    for order in builds.square_orders(env.cfg):
        await program(env, 0, square(order))
        results[f"square {order}"] = await latency_of(env, 0, square(order), square_qam(order))
    for order in builds.table_orders(env.cfg)[:6]:
        codes = table_codes(order)
        await install_table(env, codes)
        profile = Profile(order=order, table=True)
        await program(env, 1, profile)
        results[f"table {order}"] = await latency_of(env, 1, profile, table_points(codes))
    for mode, value in results.items():
        env.log.info("latency: %s, %d cycles", mode, value)
    env.log.info("latency: worst %d cycles, limit %d", max(results.values()), LATENCY_LIMIT)
    over = {mode: value for mode, value in results.items() if value > LATENCY_LIMIT}
    assert not over, f"latency above {LATENCY_LIMIT} cycles: {over}"
