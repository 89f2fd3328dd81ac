# Accuracy and GMI figures of the design

import os

import numpy as np

from iol_model import double, measure

ACCURACY_POINTS = [3.0 * step for step in range(16)]
GMI_LOW = 0.50
GMI_HIGH = 0.95
GMI_LIMIT = 0.01


def full_run():
    return os.environ.get("IOL_TARGETS", "ci") == "full"


def gmi_points(profile, points, seed, table=None, count=4000, step=0.5, source=measure.awgn):
    """Three Es/N0 values where the exact GMI lies between 50% and 95% of m.

    The window is found on a 0.5 dB grid from 0 to 45 dB with the double
    model on the channel that source draws, and the points sit at 10%, 50%
    and 90% of it.
    """
    inside = []
    for number in range(int(45.0 / step) + 1):
        snr = number * step
        channel = source(points, count, snr, seed + number)
        exact = double.demap(profile, channel.z_i, channel.z_q, channel.w, table=table, exact=True)
        ratio = measure.gmi(exact, channel.labels, profile.order) / profile.order
        if GMI_LOW <= ratio <= GMI_HIGH:
            inside.append(snr)
    if not inside:
        raise AssertionError(f"order {profile.order}: no Es/N0 in 0 to 45 dB gives a GMI in the window")
    low, high = min(inside), max(inside)
    return [round(low + (high - low) * share, 1) for share in (0.1, 0.5, 0.9)]


def saturated_codes(codes, llr_width):
    """Codes at full scale, taken as saturated (the rounded value can only reach it by saturating or by equality)."""
    return np.abs(codes) == (1 << (llr_width - 1)) - 1


def point_figures(profile, channel, codes, llr_width, table=None):
    """Accuracy and GMI of hardware codes against the double model on the same inputs."""
    exact = double.demap(profile, channel.z_i, channel.z_q, channel.w, table=table, exact=True)
    figures = measure.accuracy(codes, saturated_codes(codes, llr_width), exact, profile.shift_out)
    gmi_exact = measure.gmi(exact, channel.labels, profile.order)
    gmi_hardware = measure.gmi(codes * 2.0**profile.shift_out, channel.labels, profile.order)
    approx = double.demap(profile, channel.z_i, channel.z_q, channel.w, table=table, exact=False)
    gmi_max_log = measure.gmi(approx, channel.labels, profile.order)
    return figures, gmi_exact, gmi_hardware, gmi_max_log


def describe(figures):
    return (
        f"{figures.fraction_within_one * 100:.3f}% within 1 LSB of {figures.unsaturated} unsaturated, "
        f"worst {figures.worst:.2f} LSB, {figures.beyond_two} beyond 2, "
        f"{figures.saturated} saturated with {figures.sign_errors} sign errors"
    )
