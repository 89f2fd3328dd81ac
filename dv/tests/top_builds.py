# Every mode of a build against the bit-exact model

from dataclasses import replace

import cocotb

from iol_model.config import Profile
from iol_model.constellations import quantize_table, square_qam, table_points

from tb import builds
from tb.env import TopEnv
from tb.flows import install_table, program, score
from tb.frames import prior_frame, sym_frame
from tb.stimulus import channel_symbols, full_bank, mixed_symbols, spread_symbols, uniform_symbols

PROFILE_SLOTS = 8
FRAMES_PER_MODE = 5


def build_modes(cfg):
    """Square orders up to MaxQamLog2, then table orders up to log2 TableDepth."""
    square = [Profile(order=order) for order in builds.square_orders(cfg)]
    table = [Profile(order=order, table=True) for order in builds.table_orders(cfg)]
    return square + table


def random_format(rng, profile):
    return replace(
        profile,
        iterative=rng.random() < 0.5,
        extrinsic=rng.random() < 0.5,
        max_log=rng.random() < 0.3,
        shift_in=rng.randint(-3, 1),
        shift_out=rng.randint(-3, 1),
    )


def mixed_table(rng, points, count):
    """Channel symbols of a table, one in ten replaced by a symbol anywhere in the input range."""
    symbols = channel_symbols(rng, points, count)
    for index in range(count):
        if rng.random() < 0.1:
            symbols[index] = uniform_symbols(rng, 1)[0]
    return symbols


def mode_symbols(rng, profile, codes, count):
    if profile.table:
        points = table_points(codes[: 1 << profile.order])
        return spread_symbols(rng, points, count) if rng.random() < 0.3 else mixed_table(rng, points, count)
    if rng.random() < 0.3:
        return spread_symbols(rng, square_qam(profile.order), count)
    return mixed_symbols(rng, profile.order, count)


def describe(profile):
    words = ["table" if profile.table else "square", str(profile.order)]
    words += [name for name, flag in (("iterative", profile.iterative), ("extrinsic", profile.extrinsic), ("max-log", profile.max_log)) if flag]
    return " ".join(words) + f" s_in {profile.shift_in} s_out {profile.shift_out}"


def random_priors(rng, count):
    return [rng.choice((-128, 127)) if rng.random() < 0.05 else rng.randint(-60, 60) for _ in range(count)]


@cocotb.test()
async def every_mode(dut):
    """Every square and table mode of the build, with random formats and priors, under backpressure."""
    env = TopEnv(dut)
    await env.start()
    cfg = env.cfg
    rng = env.rng
    name, points = full_bank(cfg.table_depth)
    codes = quantize_table(points)
    await install_table(env, codes)
    modes = build_modes(cfg)
    env.log.info(
        "modes: %d square and %d table modes, tables from the first entries of %s",
        len(builds.square_orders(cfg)),
        len(builds.table_orders(cfg)),
        name,
    )

    for start in range(0, len(modes), PROFILE_SLOTS):
        batch = [random_format(rng, mode) for mode in modes[start : start + PROFILE_SLOTS]]
        for index, profile in enumerate(batch):
            await program(env, index, profile)

        # Draw each mode's frames, then shuffle them together with their prior frames
        pairs = []
        for index, profile in enumerate(batch):
            for _ in range(FRAMES_PER_MODE):
                count = rng.randint(1, 10 * env.lanes if profile.passes == 1 else 12)
                symbols = mode_symbols(rng, profile, codes, count)
                frame = sym_frame(
                    rng,
                    symbols,
                    index,
                    env.lanes,
                    mixed=rng.random() < 0.5,
                    empty_beats=0.1,
                    empty_tail=rng.random() < 0.2,
                )
                priors = None
                if profile.iterative:
                    priors = prior_frame(rng, random_priors(rng, count * profile.bits), rng.choice(("normal", "empty")))
                pairs.append((frame, priors))
        rng.shuffle(pairs)
        sym_frames = [frame for frame, _ in pairs]
        prior_frames = [priors for _, priors in pairs if priors is not None]

        env.backpressure(sym=0.3, prior=0.3, llr=0.4)
        env.log.info("modes: %d frames over %s", len(sym_frames), ", ".join(describe(profile) for profile in batch))
        env.send(sym_frames, prior_frames)
        await score(env)
        env.backpressure()
