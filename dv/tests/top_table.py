# Table constellations

import math

import cocotb
import numpy as np

from iol_model import double
from iol_model.config import Profile
from iol_model.constellations import named, quantize_table, table_points

from tb import builds
from tb.env import TopEnv
from tb.flows import (
    compare_codes,
    install_table,
    model_codes,
    program,
    run_jobs,
    score,
    split_output,
    square,
)
from tb.frames import prior_frame, sym_frame
from tb.stimulus import W_MAX, as_arrays, channel_symbols, full_bank, uniform_symbols

TABLES = {"8psk": 3, "16psk": 4, "64apsk": 6, "128apsk": 7, "256apsk": 8}


def table_profile(order, **fields):
    return Profile(order=order, table=True, **fields)


def padded(codes, depth):
    """Table codes of a constellation in a full bank of depth entries (unused entries zero)."""
    bank = np.zeros((depth, 2), dtype=np.int64)
    bank[: len(codes)] = codes
    return bank


def table_symbols(rng, codes, count):
    points = table_points(codes)
    symbols = channel_symbols(rng, points, count)
    for index in range(count):
        if rng.random() < 0.1:
            symbols[index] = uniform_symbols(rng, 1)[0]
    return symbols


async def table_traffic(dut, name):
    env = TopEnv(dut)
    order = TABLES[name]
    assert order <= env.cfg.table_log2, f"{name} does not fit a table of {env.cfg.table_depth} points"
    await env.start()
    codes = quantize_table(named(name))
    await install_table(env, codes)
    rng = env.rng
    profiles = [
        table_profile(order),
        table_profile(order, max_log=True, shift_out=rng.randint(-3, 1)),
        table_profile(order, shift_out=1),
    ]
    for index, profile in enumerate(profiles):
        await program(env, index, profile)
    env.backpressure(sym=0.3, prior=0.3, llr=0.4)

    frames = []
    for per_beat in range(1, env.lanes + 1):
        for _ in range(3):
            symbols = table_symbols(rng, codes, rng.randint(1, 12 * per_beat))
            frames.append(
                sym_frame(rng, symbols, rng.randrange(3), env.lanes, per_beat=per_beat, spread=True)
            )
    for _ in range(5):
        symbols = table_symbols(rng, codes, rng.randint(1, 40))
        frames.append(
            sym_frame(rng, symbols, rng.randrange(3), env.lanes, mixed=True, empty_beats=0.2, empty_tail=rng.random() < 0.3)
        )
    rng.shuffle(frames)
    env.log.info("table %s: %d frames, %d symbols", name, len(frames), sum(len(f.symbols) for f in frames))
    env.send(frames)
    await score(env)


def _table_test(name):
    async def run(dut):
        await table_traffic(dut, name)

    test_name = f"table_{name}"
    run.__name__ = test_name
    run.__qualname__ = test_name
    run.__doc__ = f"Random {name} frames at every lane count with backpressure."
    return cocotb.test(name=test_name)(run)


for _name in TABLES:
    globals()[f"table_{_name}"] = _table_test(_name)


@cocotb.test()
async def bpsk_closed_form(dut):
    """BPSK gives 4 w Re z, the same with max* and max-log."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, llr=0.2)
    codes = quantize_table(named("bpsk"))
    await install_table(env, codes)
    for shift_out in (-3, -2, -1, 0, 1):
        exact = table_profile(1, shift_out=shift_out)
        max_log = table_profile(1, shift_out=shift_out, max_log=True)
        await program(env, 2, exact)
        await program(env, 3, max_log)
        limit = 120 * 2.0 ** (env.llr_width - 8) * 2.0**shift_out
        symbols = []
        while len(symbols) < 48:
            z_i, z_q = env.rng.randint(-20000, 20000), env.rng.randint(-32768, 32767)
            top = max(abs(z_i), 1) / 4096
            w_limit = min(W_MAX, int(limit / (4 * top) * 16))
            symbols.append((z_i, z_q, env.rng.randint(0, w_limit)))
        got_exact, got_max_log = await run_jobs(env, [(2, exact, symbols), (3, max_log, symbols)])
        z_i, _, w = as_arrays(symbols)
        scaled = (4 * (w / 16.0) * z_i / 4096.0 / 2.0**shift_out)[:, None]
        error = np.abs(got_exact - scaled)
        env.log.info("bpsk: s_out %d, worst distance to 4 w Re z %.3f LSB", shift_out, error.max())
        assert error.max() <= 1.0, f"s_out {shift_out}: {np.count_nonzero(error > 1)} LLRs beyond 1 LSB"
        assert np.array_equal(got_exact, got_max_log), f"s_out {shift_out}: max-log differs from max*"
        table = padded(codes, env.cfg.table_depth)
        compare_codes(env, got_exact, model_codes(exact, symbols, env.llr_width, table=table), f"bpsk s_out {shift_out}")


@cocotb.test()
async def psk_boundaries_high_w(dut):
    """8-PSK and 16-PSK at w near 2^15 with z near the decision boundaries (design review R3)."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, llr=0.2)
    for name, shift_out in (("8psk", 1), ("16psk", 1), ("16psk", -2)):
        size = 1 << TABLES[name]
        codes = quantize_table(named(name))
        await install_table(env, padded(codes, env.cfg.table_depth))
        profile = table_profile(TABLES[name], shift_out=shift_out)
        await program(env, 0, profile)
        symbols = []
        for _ in range(96):
            # Boundaries between neighbours lie at multiples of 2 pi / size
            angle = 2 * math.pi * env.rng.randrange(size) / size + env.rng.uniform(-2e-4, 2e-4)
            radius = env.rng.uniform(0.5, 1.5)
            w = (1 << 19) - env.rng.randint(0, 4096)
            z_i = round(radius * math.cos(angle) * 4096)
            z_q = round(radius * math.sin(angle) * 4096)
            symbols.append((z_i, z_q, w))
        (got,) = await run_jobs(env, [(0, profile, symbols)])
        table = padded(codes, env.cfg.table_depth)
        compare_codes(env, got, model_codes(profile, symbols, env.llr_width, table=table), f"{name} at high w")
        z_i, z_q, w = as_arrays(symbols)
        exact = double.demap(profile, z_i, z_q, w, table=table) / 2.0**shift_out
        top = (1 << (env.llr_width - 1)) - 1
        unsaturated = np.abs(got) < top
        error = np.abs(got - exact)[unsaturated]
        wrong_sign = np.count_nonzero((~unsaturated) & (np.sign(got) != np.sign(exact)))
        env.log.info(
            "%s: s_out %d, %d unsaturated LLRs, worst %.3f LSB from the exact value",
            name,
            shift_out,
            error.size,
            error.max() if error.size else 0.0,
        )
        assert error.size == 0 or error.max() <= 1.0, f"{name}: {np.count_nonzero(error > 1)} LLRs beyond 1 LSB"
        assert wrong_sign == 0, f"{name}: {wrong_sign} saturated LLRs with the wrong sign"


@cocotb.test()
async def axis_matches_table(dut):
    """The square path and the table loaded with the same 16- and 64-QAM agree within 1 LSB, with priors."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, prior=0.2, llr=0.3)
    for order in (4, 6):
        if order > env.cfg.table_log2:
            env.log.info("axis vs table: %d-QAM does not fit a table of %d points", 1 << order, env.cfg.table_depth)
            continue
        codes = quantize_table(named(f"{1 << order}qam"))
        await install_table(env, padded(codes, env.cfg.table_depth))
        for shift_out, iterative in ((-2, False), (1, False), (-2, True), (0, True)):
            fields = {"shift_out": shift_out, "iterative": iterative}
            axis = square(order, **fields)
            table = table_profile(order, **fields)
            await program(env, 0, axis)
            await program(env, 1, table)
            points = table_points(codes)
            low = channel_symbols(env.rng, points, 60, es_n0_db=env.rng.uniform(0, 10))
            high = [
                (z_i, z_q, (1 << 19) - env.rng.randint(0, 1 << 12))
                for z_i, z_q, _ in channel_symbols(env.rng, points, 60)
            ]
            symbols = low + high
            sym_frames = [sym_frame(env.rng, symbols, 0, env.lanes), sym_frame(env.rng, symbols, 1, env.lanes)]
            prior_frames = []
            if iterative:
                priors = [env.rng.randint(-128, 127) for _ in range(len(symbols) * order)]
                prior_frames = [prior_frame(env.rng, priors), prior_frame(env.rng, priors)]
            start = len(env.llr_beats)
            env.send(sym_frames, prior_frames)
            await score(env, registers=False)
            got_axis, got_table = split_output(
                env, env.llr_beats[start:], [(0, axis, symbols), (1, table, symbols)]
            )
            difference = np.abs(got_axis - got_table)
            env.log.info(
                "axis vs table: %d-QAM s_out %d%s, largest difference %d LSB",
                1 << order,
                shift_out,
                " with priors" if iterative else "",
                difference.max(),
            )
            assert difference.max() <= 1, (
                f"{1 << order}-QAM: {np.count_nonzero(difference > 1)} LLRs differ by more than 1 LSB"
            )


@cocotb.test()
async def multipass_backpressure(dut):
    """Heavy output backpressure across 128- and 256-point symbols."""
    env = TopEnv(dut)
    names = [name for name in ("128apsk", "256apsk") if TABLES[name] <= env.cfg.table_log2]
    assert names, f"a table of {env.cfg.table_depth} points has no multi-pass mode"
    await env.start()
    for name in names:
        codes = quantize_table(named(name))
        await install_table(env, padded(codes, env.cfg.table_depth))
        profile = table_profile(TABLES[name])
        await program(env, 0, profile)
        env.backpressure(sym=0.1, llr=0.8)
        frames = [
            sym_frame(env.rng, table_symbols(env.rng, codes, env.rng.randint(1, 30)), 0, env.lanes, mixed=True)
            for _ in range(8)
        ]
        env.send(frames)
        await score(env)
        env.backpressure()


@cocotb.test()
async def mode_switching(dut):
    """Back-to-back frames switching square, single-pass table and multi-pass table modes."""
    env = TopEnv(dut)
    await env.start()
    cfg = env.cfg
    name, points = full_bank(cfg.table_depth)
    codes = quantize_table(points)
    await install_table(env, codes)
    env.log.info("modes: %s table loaded", name)
    # Smaller tables use the first entries of the same bank
    largest = cfg.table_log2
    profiles = {
        0: square(4),
        1: square(builds.square_order(cfg, 12), max_log=True),
        2: table_profile(min(3, largest)),
        3: table_profile(min(6, largest), shift_out=0),
        4: table_profile(min(7, largest)),
        5: table_profile(min(8, largest), max_log=True),
        6: table_profile(1),
        7: square(builds.square_order(cfg, 8), shift_out=1),
    }
    for index, profile in profiles.items():
        await program(env, index, profile)
    for pressure in (0.0, 0.4):
        env.backpressure(sym=pressure, llr=pressure)
        frames = []
        for _ in range(40):
            index = env.rng.randrange(8)
            profile = profiles[index]
            if profile.table:
                symbols = table_symbols(env.rng, codes[: 1 << profile.order], env.rng.randint(1, 12))
            else:
                symbols = channel_symbols(env.rng, named(f"{1 << profile.order}qam"), env.rng.randint(1, 12))
            frames.append(sym_frame(env.rng, symbols, index, env.lanes))
        env.log.info("modes: 40 frames switching modes, backpressure %.1f", pressure)
        env.send(frames)
        await score(env)
