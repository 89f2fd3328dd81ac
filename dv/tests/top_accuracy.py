# Accuracy and GMI of the hardware against the double-precision model

import cocotb
import numpy as np

from iol_model import channel as fading
from iol_model import measure
from iol_model.config import Profile
from iol_model.constellations import named, quantize_table, square_qam, table_points

from tb.env import TopEnv
from tb.flows import compare_codes, install_table, model_codes, program, run_jobs, square
from tb.targets import (
    ACCURACY_POINTS,
    GMI_LIMIT,
    describe,
    full_run,
    gmi_points,
    point_figures,
)

ORDER_NAMES = {2: "qpsk", 4: "16qam", 6: "64qam", 8: "256qam", 10: "1024qam", 12: "4096qam"}
TABLE_NAMES = {"8psk": 3, "16psk": 4, "64apsk": 6}
FRAME_SYMBOLS = 2000


async def run_channel(env, index, profile, channel, table=None):
    """Send a channel through the design in frames and return its codes (N, m)."""
    symbols = list(zip(channel.z_i.tolist(), channel.z_q.tolist(), channel.w.tolist()))
    jobs = [
        (index, profile, symbols[start : start + FRAME_SYMBOLS])
        for start in range(0, len(symbols), FRAME_SYMBOLS)
    ]
    results = await run_jobs(env, jobs)
    codes = np.concatenate(results)
    compare_codes(
        env, codes, model_codes(profile, symbols, env.llr_width, table=table), f"order {profile.order}"
    )
    return codes


CHANNELS = {"awgn": measure.awgn, "fading": fading.rayleigh}


async def accuracy_run(dut, profile, points, seed, table=None, channel_name="awgn"):
    """Accuracy from 0 to 45 dB and GMI at three points, for one mode at LSB 1/4."""
    source = CHANNELS[channel_name]
    env = TopEnv(dut)
    assert env.llr_width == 8, "the accuracy and GMI targets are set for 8-bit LLRs"
    if profile.table:
        assert len(table) <= env.cfg.table_depth, f"{len(table)} points do not fit the build's table"
    else:
        assert profile.order <= env.cfg.max_qam_log2, f"order {profile.order} is above the build's MaxQamLog2"
    await env.start()
    full = full_run()
    accuracy_count = 10000 if full else 400
    gmi_count = 10000 if full else 2000
    order = profile.order
    if table is not None:
        await install_table(env, table)
    await program(env, 0, profile)

    # Accuracy, 0 to 45 dB in 3 dB steps
    total = None
    for number, snr in enumerate(ACCURACY_POINTS):
        channel = source(points, accuracy_count, snr, seed + number)
        codes = await run_channel(env, 0, profile, channel, table)
        figures, *_ = point_figures(profile, channel, codes, env.llr_width, table)
        env.log.info(
            "accuracy: %s, order %d at %4.1f dB: %s, clipped z %d, w %d of %d symbols",
            channel_name,
            order,
            snr,
            describe(figures),
            channel.z_clip_count,
            channel.w_clip_count,
            accuracy_count,
        )
        total = figures if total is None else total.merge(figures)
    env.log.info("accuracy: %s, order %d over 0 to 45 dB: %s", channel_name, order, describe(total))

    # GMI at three points inside the window
    losses = []
    for number, snr in enumerate(gmi_points(profile, points, seed + 500, table, source=source)):
        channel = source(points, gmi_count, snr, seed + 900 + number)
        codes = await run_channel(env, 0, profile, channel, table)
        _, exact, hardware, max_log = point_figures(profile, channel, codes, env.llr_width, table)
        losses.append(exact - hardware)
        env.log.info(
            "gmi: %s, order %d at %4.1f dB: exact %.4f, hardware %.4f (loss %.4f), max-log loss %.4f bit per symbol",
            channel_name,
            order,
            snr,
            exact,
            hardware,
            exact - hardware,
            exact - max_log,
        )

    assert total.fraction_within_one >= 0.999, f"order {order}: {describe(total)}"
    assert total.beyond_two == 0, f"order {order}: {describe(total)}"
    assert total.sign_errors == 0, f"order {order}: {describe(total)}"
    worst = max(abs(loss) for loss in losses)
    assert worst <= GMI_LIMIT, f"order {order}: GMI off by {worst:.4f} bit per symbol"


# Offset the fading seeds so that their labels differ from the AWGN runs
FADING_SEED = 100000
PREFIXES = {"awgn": "accuracy", "fading": "accuracy_fading"}


def _order_test(order, channel_name):
    async def run(dut):
        seed = 1000 * order + (FADING_SEED if channel_name == "fading" else 0)
        await accuracy_run(dut, square(order), square_qam(order), seed, channel_name=channel_name)

    name = f"{PREFIXES[channel_name]}_{ORDER_NAMES[order]}"
    run.__name__ = name
    run.__qualname__ = name
    run.__doc__ = f"Accuracy and GMI targets of {ORDER_NAMES[order]} on the {channel_name} channel."
    return cocotb.test(name=name)(run)


def _table_test(name, channel_name):
    async def run(dut):
        codes = quantize_table(named(name))
        profile = Profile(order=TABLE_NAMES[name], table=True)
        seed = 500 * TABLE_NAMES[name] + (FADING_SEED if channel_name == "fading" else 0)
        await accuracy_run(dut, profile, table_points(codes), seed, codes, channel_name)

    test_name = f"{PREFIXES[channel_name]}_{name}"
    run.__name__ = test_name
    run.__qualname__ = test_name
    run.__doc__ = f"Accuracy and GMI targets of the {name} table on the {channel_name} channel."
    return cocotb.test(name=test_name)(run)


for _channel in PREFIXES:
    for _order in ORDER_NAMES:
        globals()[f"{PREFIXES[_channel]}_{ORDER_NAMES[_order]}"] = _order_test(_order, _channel)
    for _name in TABLE_NAMES:
        globals()[f"{PREFIXES[_channel]}_{_name}"] = _table_test(_name, _channel)
