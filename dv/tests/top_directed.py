# Directed cases of the square path

import math

import cocotb
import numpy as np

from iol_model import double
from iol_model.constellations import square_qam

from tb import builds
from tb.env import TopEnv
from tb.flows import compare_codes, model_codes, program, run_jobs, square
from tb.stimulus import W_MAX, Z_MAX, Z_MIN, as_arrays, channel_symbols


def square_orders(env):
    return builds.square_orders(env.cfg)


def example_shift(llr_width, values):
    """The finest LSB from 1/4 up at which every value fits the code range."""
    top = (1 << (llr_width - 1)) - 1
    for shift_out in (-2, -1, 0, 1):
        if max(abs(value) for value in values) / 2.0**shift_out <= top:
            return shift_out
    return 1


@cocotb.test()
async def example_16qam(dut):
    """The 16-QAM example of "Soft demapping" (section Example)."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(0.3, 0.0, 0.3)
    document = [6.4962, -1.6772, -2.5340, -5.5463]
    # Narrow LLR builds take the example at a coarser LSB, so that it does not saturate
    shift_out = example_shift(env.llr_width, document)
    profile = square(4, shift_out=shift_out)
    await program(env, 1, profile)

    symbol = (round(0.5 * 4096), round(-0.2 * 4096), 10 * 16)
    env.log.info("example: z = 0.5 - 0.2j, w = 10, codes %s", symbol)
    (codes,) = await run_jobs(env, [(1, profile, [symbol])])
    env.log.info("example: got %s, document %s at LSB 2^%d", codes[0].tolist(), document, shift_out)
    for bit, value in enumerate(document):
        scaled = value / 2.0**shift_out
        assert abs(codes[0][bit] - scaled) <= 1, (
            f"bit {bit}: code {codes[0][bit]} is more than 1 LSB from {scaled:.3f}"
        )
    compare_codes(env, codes, model_codes(profile, [symbol], env.llr_width), "example")


@cocotb.test()
async def qpsk_closed_form(dut):
    """QPSK gives 2 sqrt(2) w z per bit, the same with max* and max-log."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(0.2, 0.0, 0.2)
    jobs = []
    count = 40
    for shift_out in (-3, -2, -1, 0, 1):
        exact = square(2, shift_out=shift_out)
        max_log = square(2, shift_out=shift_out, max_log=True)
        await program(env, 2, exact)
        await program(env, 3, max_log)
        limit = 120 * 2.0 ** (env.llr_width - 8) * 2.0**shift_out
        symbols = []
        while len(symbols) < count:
            z_i, z_q = env.rng.randint(-12000, 12000), env.rng.randint(-12000, 12000)
            top = max(abs(z_i), abs(z_q), 1) / 4096
            w_limit = min(W_MAX, int(limit / (2 * math.sqrt(2) * top) * 16))
            symbols.append((z_i, z_q, env.rng.randint(0, w_limit)))
        jobs = [(2, exact, symbols), (3, max_log, symbols)]
        got_exact, got_max_log = await run_jobs(env, jobs)

        z_i, z_q, w = as_arrays(symbols)
        closed = 2 * math.sqrt(2) * (w / 16.0)[:, None] * np.stack([z_i, z_q], axis=1) / 4096.0
        scaled = closed / 2.0**shift_out
        error = np.abs(got_exact - scaled)
        env.log.info("qpsk: s_out %d, worst distance to the closed form %.3f LSB", shift_out, error.max())
        assert error.max() <= 1.0, f"s_out {shift_out}: {np.count_nonzero(error > 1)} LLRs beyond 1 LSB"
        assert np.array_equal(got_exact, got_max_log), f"s_out {shift_out}: max-log differs from max*"
        compare_codes(env, got_exact, model_codes(exact, symbols, env.llr_width), f"qpsk s_out {shift_out}")


@cocotb.test()
async def zero_reliability(dut):
    """w = 0 gives all-zero LLRs at every square order, whatever z."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(0.3, 0.0, 0.3)
    jobs = []
    for index, order in enumerate(square_orders(env)):
        profile = square(order, max_log=bool(index % 2), shift_out=env.rng.randint(-3, 1))
        await program(env, index, profile)
        symbols = [(env.rng.randint(Z_MIN, Z_MAX), env.rng.randint(Z_MIN, Z_MAX), 0) for _ in range(24)]
        symbols += [(Z_MIN, Z_MIN, 0), (Z_MAX, Z_MAX, 0), (Z_MIN, Z_MAX, 0), (0, 0, 0)]
        jobs.append((index, profile, symbols))
    results = await run_jobs(env, jobs, mixed=True)
    for (index, profile, _), codes in zip(jobs, results):
        nonzero = np.count_nonzero(codes)
        env.log.info("zero w: order %d, %d nonzero codes", profile.order, nonzero)
        assert nonzero == 0, f"order {profile.order}: {nonzero} nonzero LLRs with w = 0"


@cocotb.test()
async def maximum_reliability(dut):
    """Maximum w with z at the input range limits, far outside every constellation."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(0.3, 0.0, 0.3)
    corners = [(z_i, z_q) for z_i in (Z_MIN, Z_MAX, 0, -12000) for z_q in (Z_MIN, Z_MAX, 1, 9000)]
    jobs = []
    for index, order in enumerate(square_orders(env)):
        profile = square(order, max_log=(order == 8))
        await program(env, index, profile)
        symbols = [(z_i, z_q, W_MAX) for z_i, z_q in corners]
        symbols += [(z_i, z_q, W_MAX - env.rng.randint(0, 15)) for z_i, z_q in corners[:4]]
        jobs.append((index, profile, symbols))
    results = await run_jobs(env, jobs)
    for (index, profile, symbols), codes in zip(jobs, results):
        compare_codes(env, codes, model_codes(profile, symbols, env.llr_width), f"maximum w order {profile.order}")
        z_i, z_q, w = as_arrays(symbols)
        exact = double.demap(profile, z_i, z_q, w) / 2.0**profile.shift_out
        top = (1 << (env.llr_width - 1)) - 1
        wrong = np.count_nonzero((np.abs(codes) == top) & (np.sign(codes) != np.sign(exact)))
        assert wrong == 0, f"order {profile.order}: {wrong} saturated LLRs with the wrong sign"


@cocotb.test()
async def negate_in_phase(dut):
    """Negating z_I flips the sign of bit 0 and leaves every other bit unchanged."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(0.3, 0.0, 0.3)
    jobs = []
    for index, order in enumerate(square_orders(env)):
        profile = square(order, max_log=(order == 6))
        await program(env, index, profile)
        base = channel_symbols(env.rng, square_qam(order), 20)
        base = [(max(z_i, -Z_MAX), z_q, w) for z_i, z_q, w in base]
        symbols = [symbol for z_i, z_q, w in base for symbol in ((z_i, z_q, w), (-z_i, z_q, w))]
        jobs.append((index, profile, symbols))
    results = await run_jobs(env, jobs, mixed=True)
    for (index, profile, symbols), codes in zip(jobs, results):
        plain, negated = codes[0::2], codes[1::2]
        assert np.array_equal(negated[:, 0], -plain[:, 0]), f"order {profile.order}: bit 0 not negated"
        assert np.array_equal(negated[:, 1:], plain[:, 1:]), f"order {profile.order}: other bits changed"
        env.log.info("negate: order %d holds over %d pairs", profile.order, len(plain))
        compare_codes(env, codes, model_codes(profile, symbols, env.llr_width), f"negate order {profile.order}")
