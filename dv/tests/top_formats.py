# Output formats: LSB weights, prior weights, output type, max-log and LLR width

import itertools

import cocotb
import numpy as np

from iol_model.config import Profile
from iol_model.constellations import named, quantize_table, square_qam

from tb import builds
from tb.env import TopEnv
from tb.flows import install_table, program, run_jobs, score, split_output
from tb.frames import LLRS_PER_BEAT, prior_frame, sym_frame
from tb.scoreboard import llr_frames
from tb.stimulus import Z_MAX, Z_MIN, spread_symbols

SHIFTS = (-3, -2, -1, 0, 1)
PROFILE_SLOTS = 8
PRIOR_CODES = list(range(-128, 128))


def batches(items, size=PROFILE_SLOTS):
    for start in range(0, len(items), size):
        yield items[start : start + size]


def random_priors(rng, count):
    return [rng.choice((-128, -127, 127)) if rng.random() < 0.1 else rng.randint(-80, 80) for _ in range(count)]


@cocotb.test()
async def format_options(dut):
    """Every s_out, s_in, posterior and extrinsic, max-log and max* combination against the model."""
    env = TopEnv(dut)
    await env.start()
    rng = env.rng
    orders = builds.square_orders(env.cfg)
    formats = list(itertools.product(SHIFTS, SHIFTS, (False, True), (False, True)))
    env.log.info("formats: %d combinations at %d-bit LLRs", len(formats), env.llr_width)
    seen = {shift: [0, 0] for shift in SHIFTS}

    for number, batch in enumerate(batches(formats)):
        profiles = []
        for index, (shift_out, shift_in, extrinsic, max_log) in enumerate(batch):
            profile = Profile(
                order=rng.choice(orders),
                iterative=True,
                extrinsic=extrinsic,
                max_log=max_log,
                shift_in=shift_in,
                shift_out=shift_out,
            )
            await program(env, index, profile)
            profiles.append(profile)

        sym_frames = []
        prior_frames = []
        for index, profile in enumerate(profiles):
            count = rng.randint(8, 24)
            symbols = spread_symbols(rng, square_qam(profile.order), count)
            sym_frames.append(sym_frame(rng, symbols, index, env.lanes, mixed=rng.random() < 0.5))
            prior_frames.append(prior_frame(rng, random_priors(rng, count * profile.bits)))
        env.backpressure(sym=0.2, prior=0.3, llr=0.3)
        env.send(sym_frames, prior_frames)
        expectation = await score(env)
        env.backpressure()

        # Count saturated and unsaturated nonzero codes per s_out from the model
        for result in expectation.results[-len(profiles) :]:
            codes = np.asarray(result.codes)
            saturated = np.abs(codes) == builds.llr_limit(env.cfg)
            seen[result.profile.shift_out][0] += int(np.count_nonzero(saturated))
            seen[result.profile.shift_out][1] += int(np.count_nonzero(~saturated & (codes != 0)))
        env.log.info("formats: batch %d of %d matches the model", number + 1, -(-len(formats) // PROFILE_SLOTS))

    for shift_out, (saturated, inside) in seen.items():
        env.log.info("formats: s_out %d gave %d saturated and %d unsaturated nonzero LLRs", shift_out, saturated, inside)
        assert saturated and inside, f"s_out {shift_out}: the stimulus missed saturated or unsaturated LLRs"


def scaled_code(code, shift_in, shift_out, limit):
    """A prior code weighted 2^s_in at LSB 2^s_out, rounded half away from zero and saturated."""
    value = max(code, -127) * 2.0 ** (shift_in - shift_out)
    magnitude = int(np.floor(abs(value) + 0.5))
    return int(np.sign(value)) * min(magnitude, limit), magnitude > limit


@cocotb.test()
async def prior_scaling(dut):
    """With w = 0 the posterior is the prior at every s_in and s_out, and the extrinsic output is zero.

    Every prior code from -128 to 127 is sent at each of the 25 weight
    pairs, so rounding ties, the -128 code and the saturation limit of the
    build are all reached. The expected codes come from the closed form.
    """
    env = TopEnv(dut)
    await env.start()
    rng = env.rng
    limit = builds.llr_limit(env.cfg)
    orders = builds.square_orders(env.cfg)
    pairs = list(itertools.product(SHIFTS, SHIFTS))
    modes = [(shift_in, shift_out, extrinsic) for shift_in, shift_out in pairs for extrinsic in (False, True)]
    env.backpressure(sym=0.2, prior=0.2, llr=0.2)
    saturated_total = 0

    for batch in batches(modes):
        jobs = []
        prior_frames = []
        expected = []
        for index, (shift_in, shift_out, extrinsic) in enumerate(batch):
            order = rng.choice(orders)
            profile = Profile(
                order=order,
                iterative=True,
                extrinsic=extrinsic,
                max_log=rng.random() < 0.5,
                shift_in=shift_in,
                shift_out=shift_out,
            )
            await program(env, index, profile)
            codes = list(PRIOR_CODES)
            rng.shuffle(codes)
            count = -(-len(codes) // order)
            codes += [rng.randint(-128, 127) for _ in range(count * order - len(codes))]
            symbols = [(rng.randint(Z_MIN, Z_MAX), rng.randint(Z_MIN, Z_MAX), 0) for _ in range(count)]
            jobs.append((index, profile, symbols))
            prior_frames.append(prior_frame(rng, codes))
            wanted = np.zeros((count, order), dtype=np.int64)
            if not extrinsic:
                closed = [scaled_code(code, shift_in, shift_out, limit) for code in codes]
                wanted = np.array([code for code, _ in closed], dtype=np.int64).reshape(count, order)
                saturated_total += sum(flag for _, flag in closed)
            expected.append(wanted)

        start = len(env.llr_beats)
        env.send([sym_frame(rng, symbols, index, env.lanes) for index, _, symbols in jobs], prior_frames)
        await score(env)
        got = split_output(env, env.llr_beats[start:], jobs)
        for (index, profile, _), codes, wanted in zip(jobs, got, expected):
            wrong = np.argwhere(codes != wanted)
            for symbol, bit in wrong[:6]:
                env.log.error(
                    "prior scaling: s_in %d s_out %d %s: symbol %d bit %d code %d, closed form %d",
                    profile.shift_in,
                    profile.shift_out,
                    "extrinsic" if profile.extrinsic else "posterior",
                    symbol,
                    bit,
                    codes[symbol, bit],
                    wanted[symbol, bit],
                )
            assert wrong.size == 0, (
                f"s_in {profile.shift_in} s_out {profile.shift_out}"
                f"{' extrinsic' if profile.extrinsic else ''}: {len(wrong)} codes differ from the closed form"
            )
        env.log.info("prior scaling: %s match the closed form", ", ".join(f"({a}, {b}, {'E' if c else 'L'})" for a, b, c in batch))
    env.log.info("prior scaling: %d posterior codes saturated at +-%d", saturated_total, limit)
    assert saturated_total, "no prior reached the saturation limit"


def keep_of(count, width):
    """tkeep of a beat of count LLRs: the bytes that overlap the first count*width bits."""
    return (1 << -(-count * width // 8)) - 1


@cocotb.test()
async def partial_beats(dut):
    """Beats of every LLR count from 1 to 32 at the build's LLR width, with tkeep and zero padding checked."""
    env = TopEnv(dut)
    await env.start()
    rng = env.rng
    width = env.llr_width
    assert len(dut.m_axis_llr_tdata) == LLRS_PER_BEAT * width, f"m_axis_llr_tdata is {len(dut.m_axis_llr_tdata)} bits"
    assert len(dut.m_axis_llr_tkeep) == LLRS_PER_BEAT * width // 8, f"m_axis_llr_tkeep is {len(dut.m_axis_llr_tkeep)} bits"

    # BPSK gives one LLR per symbol, so a frame of N symbols ends in a beat of N mod 32
    codes = quantize_table(named("bpsk"))
    await install_table(env, codes)
    bpsk = Profile(order=1, table=True, shift_out=rng.randint(-3, 1))
    qpsk = Profile(order=2, shift_out=rng.randint(-3, 1), max_log=True)
    await program(env, 0, bpsk)
    await program(env, 1, qpsk)
    env.backpressure(sym=0.3, llr=0.4)
    sizes = list(range(1, LLRS_PER_BEAT + 1)) + [LLRS_PER_BEAT + 1, 2 * LLRS_PER_BEAT - 1, 2 * LLRS_PER_BEAT + 7]
    rng.shuffle(sizes)
    jobs = [(0, bpsk, spread_symbols(rng, [1.0, -1.0], size)) for size in sizes]
    jobs += [(1, qpsk, spread_symbols(rng, square_qam(2), size)) for size in (1, 3, 15, 16, 17)]
    start = len(env.llr_beats)
    await run_jobs(env, jobs, mixed=True)
    await score(env)

    frames, _ = llr_frames(env.llr_beats[start:], width)
    counts = set()
    for frame, (_, profile, symbols) in zip(frames, jobs):
        count = len(symbols) * profile.bits
        for position, beat in enumerate(frame):
            valid = min(LLRS_PER_BEAT, count - LLRS_PER_BEAT * position)
            counts.add(valid)
            assert beat.keep == keep_of(valid, width), (
                f"{valid} LLRs of {width} bits: tkeep 0x{beat.keep:x}, expected 0x{keep_of(valid, width):x}"
            )
            assert beat.data >> (valid * width) == 0, f"{valid} LLRs of {width} bits: nonzero bits above the last LLR"
    missing = set(range(1, LLRS_PER_BEAT + 1)) - counts
    assert not missing, f"no beat with {sorted(missing)} LLRs"
    env.log.info("partial beats: tkeep and padding right for every count 1 to 32 at %d-bit LLRs", width)
