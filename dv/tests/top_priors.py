# Priors and extrinsic output

import cocotb
import numpy as np

from iol_model import double
from iol_model.config import Profile
from iol_model.constellations import named, quantize_table, square_qam, table_points

from tb import builds, regs
from tb.env import TopEnv
from tb.flows import install_table, program, score, split_output, square
from tb.frames import empty_sym_frame, prior_frame, sym_frame
from tb.stimulus import as_arrays, channel_symbols, mixed_symbols

SQUARE_ORDERS = (2, 4, 6, 8, 10, 12)


def square_orders(env):
    return builds.square_orders(env.cfg)


def random_priors(rng, count, saturated=0.1):
    """Prior codes with some at the limits, -128 included."""
    codes = []
    for _ in range(count):
        draw = rng.random()
        if draw < saturated:
            codes.append(rng.choice((-128, -127, 127)))
        else:
            codes.append(rng.randint(-40, 40))
    return codes


def iterative_frames(env, index, profile, count, sizes=(1, 30), tails=("normal",), empty=0.0):
    """Symbol frames and their prior frames."""
    sym_frames = []
    prior_frames = []
    for _ in range(count):
        if env.rng.random() < empty:
            sym_frames.append(empty_sym_frame(env.rng, index, env.lanes, beats=env.rng.randint(1, 2)))
            prior_frames.append(prior_frame(env.rng, []))
            continue
        size = env.rng.randint(*sizes)
        symbols = mixed_symbols(env.rng, profile.order, size)
        sym_frames.append(sym_frame(env.rng, symbols, index, env.lanes, mixed=env.rng.random() < 0.3))
        tail = env.rng.choice(tails)
        prior_frames.append(
            prior_frame(env.rng, random_priors(env.rng, size * profile.bits), tail, env.rng.randint(1, 40))
        )
    return sym_frames, prior_frames


async def prior_traffic(dut, order):
    env = TopEnv(dut)
    assert order <= env.cfg.max_qam_log2, f"order {order} is above the build's MaxQamLog2"
    await env.start()
    env.backpressure(sym=0.3, prior=0.3, llr=0.4)
    rng = env.rng
    profiles = {
        0: square(order, iterative=True, shift_in=rng.randint(-3, 1)),
        1: square(order, iterative=True, extrinsic=True, shift_in=rng.randint(-3, 1)),
        2: square(order, iterative=True, extrinsic=True, max_log=True, shift_out=rng.randint(-3, 1)),
        3: square(order),
    }
    for index, profile in profiles.items():
        await program(env, index, profile)
    sym_frames = []
    prior_frames = []
    for _ in range(12):
        index = rng.randrange(4)
        frames, priors = iterative_frames(env, index, profiles[index], 1, tails=("normal", "empty"))
        sym_frames += frames
        if profiles[index].iterative:
            prior_frames += priors
    env.log.info("priors: order %d, %d frames, %d prior frames", order, len(sym_frames), len(prior_frames))
    env.send(sym_frames, prior_frames)
    await score(env)


def _order_test(order):
    async def run(dut):
        await prior_traffic(dut, order)

    name = f"priors_order_{order}"
    run.__name__ = name
    run.__qualname__ = name
    run.__doc__ = f"Iterative frames of order {order} with backpressure on all three streams."
    return cocotb.test(name=name)(run)


for _order in SQUARE_ORDERS:
    globals()[f"priors_order_{_order}"] = _order_test(_order)


@cocotb.test()
async def extrinsic_ignores_own_prior(dut):
    """E_k does not depend on La_k, bit-exactly, for square and table modes."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, prior=0.2, llr=0.2)
    cases = [(square(order, iterative=True, extrinsic=True, shift_in=1), None) for order in square_orders(env)]
    codes_16psk = quantize_table(named("16psk"))
    cases.append((Profile(order=4, table=True, iterative=True, extrinsic=True, shift_in=0), codes_16psk))
    for profile, table in cases:
        if table is not None:
            await install_table(env, table)
            points = table_points(table)
        else:
            points = square_qam(profile.order)
        await program(env, 0, profile)
        base = channel_symbols(env.rng, points, 32)
        bits = profile.bits
        symbols = []
        priors = []
        flipped = []
        for symbol in base:
            codes = random_priors(env.rng, bits, 0.3)
            bit = env.rng.randrange(bits)
            other = list(codes)
            other[bit] = env.rng.choice((-128, 127, -codes[bit], env.rng.randint(-127, 127)))
            symbols += [symbol, symbol]
            priors += codes + other
            flipped.append(bit)
        env.send(
            [sym_frame(env.rng, symbols, 0, env.lanes)],
            [prior_frame(env.rng, priors)],
        )
        start = len(env.llr_beats)
        await score(env, registers=False)
        (got,) = split_output(env, env.llr_beats[start:], [(0, profile, symbols)])
        for number, bit in enumerate(flipped):
            first, second = got[2 * number], got[2 * number + 1]
            assert first[bit] == second[bit], (
                f"order {profile.order}: E_{bit} changed from {first[bit]} to {second[bit]} with La_{bit}"
            )
        env.log.info("extrinsic: order %d%s, E_k unchanged over %d prior changes", profile.order, " table" if table is not None else "", len(flipped))


@cocotb.test()
async def opposing_saturated_priors(dut):
    """Priors at full scale that oppose the channel decision."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, prior=0.3, llr=0.3)
    orders = [order for order in (2, 4, 8, 12) if order <= env.cfg.max_qam_log2]
    for index, order in enumerate(orders):
        profile = square(order, iterative=True, shift_in=1, shift_out=1)
        await program(env, index, profile)
        symbols = channel_symbols(env.rng, square_qam(order), 60)
        z_i, z_q, w = as_arrays(symbols)
        plain = double.demap(square(order), z_i, z_q, w)
        priors = np.where(plain > 0, -128, 127).reshape(-1).tolist()
        env.send([sym_frame(env.rng, symbols, index, env.lanes)], [prior_frame(env.rng, priors, "empty")])
        start = len(env.llr_beats)
        await score(env, registers=False)
        (got,) = split_output(env, env.llr_beats[start:], [(index, profile, symbols)])
        exact = double.demap(profile, z_i, z_q, w, priors=np.array(priors).reshape(len(symbols), order))
        scaled = exact / 2.0**profile.shift_out
        top = (1 << (env.llr_width - 1)) - 1
        unsaturated = np.abs(got) < top
        error = np.abs(got - scaled)[unsaturated]
        wrong = np.count_nonzero(~unsaturated & (np.sign(got) != np.sign(scaled)))
        env.log.info(
            "opposing priors: order %d, worst %.3f LSB over %d unsaturated, %d saturated",
            order,
            error.max() if error.size else 0.0,
            error.size,
            np.count_nonzero(~unsaturated),
        )
        assert error.size == 0 or error.max() <= 2.0
        assert wrong == 0, f"order {order}: {wrong} saturated LLRs with the wrong sign"


@cocotb.test()
async def zero_reliability_with_priors(dut):
    """w = 0 with priors gives zero extrinsic LLRs and a posterior equal to the prior."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, prior=0.2, llr=0.2)
    top = builds.llr_limit(env.cfg)
    for order in square_orders(env):
        shift = env.rng.randint(-3, 1)
        extrinsic = square(order, iterative=True, extrinsic=True, shift_in=shift, shift_out=shift)
        posterior = square(order, iterative=True, shift_in=shift, shift_out=shift)
        await program(env, 0, extrinsic)
        await program(env, 1, posterior)
        symbols = [(env.rng.randint(-32768, 32767), env.rng.randint(-32768, 32767), 0) for _ in range(20)]
        priors = random_priors(env.rng, 20 * order, 0.2)
        env.send(
            [sym_frame(env.rng, symbols, 0, env.lanes), sym_frame(env.rng, symbols, 1, env.lanes)],
            [prior_frame(env.rng, priors), prior_frame(env.rng, priors)],
        )
        start = len(env.llr_beats)
        await score(env, registers=False)
        got_e, got_l = split_output(
            env, env.llr_beats[start:], [(0, extrinsic, symbols), (1, posterior, symbols)]
        )
        assert np.count_nonzero(got_e) == 0, f"order {order}: nonzero extrinsic LLRs with w = 0"
        # The posterior is the prior code, saturated to the build's LLR range
        expected = np.clip(np.array(priors), -top, top).reshape(20, order)
        assert np.array_equal(got_l, expected), f"order {order}: posterior differs from the prior with w = 0"
        env.log.info("zero w: order %d, E = 0 and L = La at s_in = s_out = %d", order, shift)


@cocotb.test()
async def prior_frame_shapes(dut):
    """Late, short, long and empty-tlast prior frames with backpressure on all three streams."""
    env = TopEnv(dut)
    await env.start()
    await env.regs.write(regs.IRQ_ENABLE, regs.PRIOR_SHORT | regs.PRIOR_LONG)
    largest = env.cfg.max_qam_log2
    profiles = {
        0: square(6, iterative=True),
        1: square(largest, iterative=True, extrinsic=True),
        2: square(builds.square_order(env.cfg, 8)),
    }
    for index, profile in profiles.items():
        await program(env, index, profile)
    env.backpressure(sym=0.3, prior=0.5, llr=0.4)

    # Normal and empty-tlast ends first, which must raise no status
    sym_frames = []
    prior_frames = []
    for _ in range(10):
        index = env.rng.randrange(2)
        frames, priors = iterative_frames(env, index, profiles[index], 1, tails=("normal", "empty"))
        sym_frames += frames
        prior_frames += priors
    env.send(sym_frames, prior_frames)
    expectation = await score(env)
    assert expectation.status & (regs.PRIOR_SHORT | regs.PRIOR_LONG) == 0

    # Late priors: the symbols wait for them
    frames, priors = iterative_frames(env, 0, profiles[0], 3)
    env.send(frames)
    await env.clocks(200)
    env.send(prior_frames=priors)
    await score(env)

    # Short and long prior frames
    sym_frames = []
    prior_frames = []
    for tail in ("short", "long", "normal", "long", "short", "empty"):
        frames, priors = iterative_frames(env, 1, profiles[1], 1, sizes=(2, 12), tails=(tail,))
        sym_frames += frames
        prior_frames += priors
        sym_frames += [sym_frame(env.rng, mixed_symbols(env.rng, 8, 5), 2, env.lanes)]
    env.send(sym_frames, prior_frames)
    expectation = await score(env)
    assert expectation.status & regs.PRIOR_SHORT and expectation.status & regs.PRIOR_LONG
    assert int(dut.irq.value), "irq low with PRIOR_SHORT and PRIOR_LONG set and enabled"


@cocotb.test()
async def empty_iterative_frames(dut):
    """An empty iterative frame takes one prior frame, and normal iterative frames follow."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.3, prior=0.3, llr=0.3)
    profile = square(4, iterative=True, extrinsic=True)
    await program(env, 3, profile)
    sym_frames = [empty_sym_frame(env.rng, 3, env.lanes)]
    prior_frames = [prior_frame(env.rng, [])]
    frames, priors = iterative_frames(env, 3, profile, 6, empty=0.3)
    env.send(sym_frames + frames, prior_frames + priors)
    expectation = await score(env)
    assert expectation.status & regs.EMPTY_FRAME
