# Rayleigh fading with a fresh w per symbol

import cocotb
import numpy as np

from iol_model import channel as fading
from iol_model.config import Profile
from iol_model.constellations import named, quantize_table, square_qam, table_points

from tb.env import TopEnv
from tb.flows import install_table, program, score, split_output, square
from tb.frames import sym_frame
from tb.stimulus import W_MAX
from tb.targets import describe, point_figures

ES_N0_DB = (0.0, 15.0, 30.0, 45.0)
COHERENCE = 8
W_BITS = 20


def profiles():
    """Profiles by index, and whether each one is held to the accuracy rules."""
    return [
        (square(12), True),
        (square(8), True),
        (square(4), True),
        (square(2), True),
        (Profile(order=6, table=True), True),
        (square(10, max_log=True, shift_out=-3), False),
        (square(6, shift_out=1), False),
    ]


def draw_jobs(rng, chosen, codes):
    """One frame per profile and Es/N0, alternating fast and slow fading, in random order."""
    drawn_frames = []
    for snr in ES_N0_DB:
        for index, (profile, _) in enumerate(chosen):
            points = table_points(codes) if profile.table else square_qam(profile.order)
            count = rng.randint(12, 30) if snr else rng.randint(40, 60)
            coherence = COHERENCE if len(drawn_frames) % 2 else None
            drawn = fading.rayleigh(points, count, snr, rng.getrandbits(32), coherence)
            symbols = list(zip(drawn.z_i.tolist(), drawn.z_q.tolist(), drawn.w.tolist()))
            drawn_frames.append(((index, profile, symbols), drawn))
    rng.shuffle(drawn_frames)
    return [job for job, _ in drawn_frames], [drawn for _, drawn in drawn_frames]


def check_w_spread(env, symbols):
    """w must reach 0, the top code and every power-of-two band in between."""
    w = np.array([symbol[2] for symbol in symbols], dtype=np.int64)
    assert np.any(w == 0), "no symbol with w = 0"
    assert np.any(w == W_MAX), "no symbol with w at the top code"
    bands = {int(value).bit_length() - 1 for value in w if value}
    missing = sorted(set(range(W_BITS)) - bands)
    assert not missing, f"w never falls in [2^b, 2^(b+1)) for b in {missing}"
    env.log.info("stimulus: w covers 0, every band from 2^0 to 2^19 and the top code")


@cocotb.test()
async def fading_mixed_orders(dut):
    """Square and table frames through fast and slow fading, with backpressure, against the model."""
    env = TopEnv(dut)
    assert env.cfg.max_qam_log2 == 12 and env.cfg.table_depth >= 64, "runs on the default build"
    await env.start()
    rng = env.rng
    codes = quantize_table(named("64apsk"))
    await install_table(env, codes)
    chosen = profiles()
    for index, (profile, _) in enumerate(chosen):
        await program(env, index, profile)
    env.backpressure(sym=0.3, llr=0.4)

    jobs, channels = draw_jobs(rng, chosen, codes)
    clipped_z = sum(drawn.z_clip_count for drawn in channels)
    clipped_w = sum(drawn.w_clip_count for drawn in channels)
    env.log.info(
        "fading: %d frames, %d symbols, clipped z %d, w %d",
        len(jobs),
        sum(len(job[2]) for job in jobs),
        clipped_z,
        clipped_w,
    )
    check_w_spread(env, [symbol for job in jobs for symbol in job[2]])
    assert clipped_z and clipped_w, "the stimulus must clip both z and w"

    # Score every beat and the registers against the model
    frames = [
        sym_frame(rng, symbols, index, env.lanes, mixed=True, empty_beats=0.1)
        for index, _, symbols in jobs
    ]
    env.send(frames)
    await score(env)

    # Hold the LSB-1/4 max* frames to the accuracy rules against the double model
    results = split_output(env, env.llr_beats, jobs)
    merged = None
    for (index, profile, _), drawn, hardware in zip(jobs, channels, results):
        if not chosen[index][1]:
            continue
        table = codes if profile.table else None
        figures, *_ = point_figures(profile, drawn, hardware, env.llr_width, table)
        merged = figures if merged is None else merged.merge(figures)
    env.log.info("accuracy: %s", describe(merged))
    assert merged.fraction_within_one >= 0.999, describe(merged)
    assert merged.beyond_two == 0, describe(merged)
    assert merged.sign_errors == 0, describe(merged)
