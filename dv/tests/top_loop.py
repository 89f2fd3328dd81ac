# Iterative demapping and decoding through the top level

from dataclasses import dataclass

import cocotb
import numpy as np

from iol_model import loop
from iol_model.config import Profile
from iol_model.constellations import quantize_table, square_qam

from tb.env import TopEnv
from tb.flows import install_table, program, score, split_output, square
from tb.frames import prior_frame, sym_frame
from tb.stimulus import channel_symbols
from tb.targets import full_run

SHIFT = -2
PASSES = 4
ITERATIONS = 20
TOLERANCE_DB = 0.25
PROFILE_INDEX = 5


@dataclass(frozen=True)
class Setup:
    code: str
    short_points: tuple
    long_points: tuple
    short_codewords: int
    long_codewords: int
    converges: bool


SETUPS = {
    "gray_16qam": Setup("3/4", (10.25,), (10.0, 10.25, 10.5), 3, 32, False),
    "sp_8psk": Setup("1/2", (6.5,), (6.0, 6.5, 7.0), 3, 32, True),
}


def setup_profile(name):
    if name == "gray_16qam":
        return square(4, iterative=True, extrinsic=True, shift_in=SHIFT, shift_out=SHIFT), None
    table = quantize_table(loop.set_partitioned_psk(8))
    profile = Profile(order=3, table=True, iterative=True, extrinsic=True, shift_in=SHIFT, shift_out=SHIFT)
    return profile, table


def padded(codes, depth):
    bank = np.zeros((depth, 2), dtype=np.int64)
    bank[: len(codes)] = codes
    return bank


async def hardware_pass(env, link, profile, codes):
    """Send every codeword with its prior frame and return the design's codes (symbols, m)."""
    # Build one symbol frame and one prior frame per codeword
    symbols = link.symbols()
    per_codeword = link.symbols_per_codeword
    sym_frames = []
    prior_frames = []
    jobs = []
    for number in range(link.codeword_count):
        part = symbols[number * per_codeword : (number + 1) * per_codeword]
        priors = codes[number * per_codeword : (number + 1) * per_codeword].reshape(-1).tolist()
        sym_frames.append(sym_frame(env.rng, part, PROFILE_INDEX, env.lanes, mixed=env.rng.random() < 0.3))
        prior_frames.append(prior_frame(env.rng, priors, env.rng.choice(("normal", "empty"))))
        jobs.append((PROFILE_INDEX, profile, part))

    # Send them and score every output beat against the bit-exact model
    start = len(env.llr_beats)
    env.send(sym_frames, prior_frames)
    await score(env)
    return np.concatenate(split_output(env, env.llr_beats[start:], jobs))


async def loop_point(env, name, setup, profile, table, es_n0_db, codewords):
    """Run the loop through the design at one Es/N0 and check it against the double model."""
    points = loop.model_points(profile, table)
    link = loop.Link(setup.code, points, es_n0_db, codewords, env.seed)
    env.log.info(
        "loop: %s, rate %s, %.2f dB, %d codewords of %d bits, %d symbols per pass",
        name,
        setup.code,
        es_n0_db,
        codewords,
        link.code.length,
        len(link.channel.labels),
    )

    # Close the loop through the design
    hardware = loop.OuterLoop(link, ITERATIONS)
    for number in range(PASSES):
        codes = loop.prior_codes(hardware.priors(), profile.shift_in)
        output = await hardware_pass(env, link, profile, codes)
        hardware.absorb(output * 2.0**profile.shift_out)
        env.log.info(
            "loop: %s %.2f dB pass %d, %d demapper hard-decision errors, %d information bit errors",
            name,
            es_n0_db,
            number + 1,
            hardware.channel_errors[-1],
            hardware.errors[-1],
        )

    # Run the double-precision loop here and at the edges of the tolerance
    double = loop.run_double(link, profile, PASSES, ITERATIONS, table)
    better, worse = loop.window(
        setup.code, points, es_n0_db, codewords, env.seed, profile, PASSES, TOLERANCE_DB, ITERATIONS, table
    )
    bits = hardware.info_bits
    env.log.info(
        "loop: %s %.2f dB BER per pass, design %s, double %s, double at -/+%.2f dB after the last pass %.2e / %.2e",
        name,
        es_n0_db,
        " ".join(f"{rate:.2e}" for rate in hardware.bit_error_rates()),
        " ".join(f"{rate:.2e}" for rate in double.bit_error_rates()),
        TOLERANCE_DB,
        worse / bits,
        better / bits,
    )
    return hardware, double, better, worse


async def loop_run(dut, name):
    env = TopEnv(dut)
    setup = SETUPS[name]
    profile, table = setup_profile(name)
    await env.start()

    # Load the table and the loop's profile
    if table is not None:
        await install_table(env, padded(table, env.cfg.table_depth))
    await program(env, PROFILE_INDEX, profile)
    env.backpressure(sym=0.3, prior=0.3, llr=0.3)

    # Check each Es/N0 point against the double loop
    full = full_run()
    points = setup.long_points if full else setup.short_points
    codewords = setup.long_codewords if full else setup.short_codewords
    failures = []
    for es_n0_db in points:
        hardware, double, better, worse = await loop_point(env, name, setup, profile, table, es_n0_db, codewords)
        last = hardware.errors[-1]
        if not better <= last <= worse:
            failures.append(
                f"{es_n0_db} dB: {last} errors after the last pass, outside the double loop's "
                f"{better} to {worse} at +/-{TOLERANCE_DB} dB"
            )
        if setup.converges:
            if not double.errors[-1] < double.errors[0]:
                failures.append(f"{es_n0_db} dB: the double loop does not converge ({double.errors})")
            if not last < hardware.errors[0]:
                failures.append(f"{es_n0_db} dB: the loop does not converge ({hardware.errors})")
    assert not failures, f"{name}: " + "; ".join(failures)


def _loop_test(name):
    async def run(dut):
        await loop_run(dut, name)

    test_name = f"loop_{name}"
    run.__name__ = test_name
    run.__qualname__ = test_name
    run.__doc__ = f"Closed loop of {name} with an LDPC decoder, every pass scored bit-exactly."
    return cocotb.test(name=test_name)(run)


for _name in SETUPS:
    globals()[f"loop_{_name}"] = _loop_test(_name)


@cocotb.test()
async def loop_priors_first(dut):
    """The decoder's prior frame arrives before the held symbols, with no backpressure."""
    env = TopEnv(dut)
    await env.start()
    profile = square(2, iterative=True, extrinsic=True, shift_in=SHIFT, shift_out=SHIFT)
    await program(env, PROFILE_INDEX, profile)

    # Send each prior frame a few cycles ahead of its symbols
    for count in (17, 40, 100):
        symbols = channel_symbols(env.rng, square_qam(2), count, es_n0_db=3.0)
        priors = [env.rng.randint(-127, 127) for _ in range(count * profile.bits)]
        env.send(prior_frames=[prior_frame(env.rng, priors)])
        await env.clocks(5)
        env.send([sym_frame(env.rng, symbols, PROFILE_INDEX, env.lanes)])
        await score(env)
        env.log.info("priors first: %d symbols after a prior frame of %d beats", count, -(-len(priors) // 32))
