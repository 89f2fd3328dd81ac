#!/usr/bin/env python3
"""max* correction error study"""

import argparse
import math
import os
import sys
import time

os.environ.setdefault("OMP_NUM_THREADS", "2")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "2")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from iol_model import channel, constellations, measure, numerics  # noqa: E402
from iol_model.config import Profile  # noqa: E402

SYMBOLS = 10000
ACCURACY_POINTS = range(0, 46, 3)
GMI_LIMIT = 0.01
LOW_SNR_DB = 12
MAX_SHIFT = 8

# Es/N0 in dB where the exact GMI is 50 to 95% of m, three per constellation
GMI_POINTS = {
    "QPSK": (1, 4, 6),
    "16-QAM": (6, 9, 12),
    "64-QAM": (10, 14, 18),
    "256-QAM": (14, 19, 23),
    "1024-QAM": (18, 24, 29),
    "4096-QAM": (22, 28, 34),
    "8-PSK": (4, 7, 10),
    "16-PSK": (7, 11, 15),
    "64-APSK": (10, 14, 18),
}

# The same for flat Rayleigh fading at average Es/N0, a fresh h per symbol
FADING_GMI_POINTS = {
    "QPSK": (3, 8, 13),
    "16-QAM": (9, 14, 19),
    "64-QAM": (13, 18, 24),
    "256-QAM": (17, 23, 30),
    "1024-QAM": (21, 27, 34),
    "4096-QAM": (25, 32, 39),
    "8-PSK": (7, 12, 17),
    "16-PSK": (10, 16, 22),
    "64-APSK": (13, 19, 25),
}

# Source, GMI points and seed purposes of each channel
CHANNELS = {
    "awgn": (measure.awgn, GMI_POINTS, (1, 2)),
    "fading": (channel.rayleigh, FADING_GMI_POINTS, (3, 4)),
}


def cases():
    """(name, profile, table codes or None) of every constellation in the study."""
    out = []
    for order in range(2, 14, 2):
        name = "QPSK" if order == 2 else f"{1 << order}-QAM"
        out.append((name, Profile(order=order), None))
    for name, key in (("8-PSK", "8psk"), ("16-PSK", "16psk"), ("64-APSK", "64apsk")):
        codes = constellations.quantize_table(constellations.named(key))
        out.append((name, Profile(order=len(codes).bit_length() - 1, table=True), codes))
    return out


def seed_of(index, es_n0_db, purpose):
    return 1_000_000 * purpose + 1000 * index + es_n0_db


# Table search


def exact_correction(frac, count):
    d = np.arange(count)
    return np.log1p(np.exp(-d / 2.0**frac)) * 2.0**frac


def slope_choices():
    out = [(0, 0)]
    for a in range(1, MAX_SHIFT + 1):
        out.append((a, 0))
        out.extend((a, b) for b in range(a + 1, MAX_SHIFT + 1))
    return out


def search_table(frac, segments=8):
    """Minimax 8-segment table over integer d, including the zero tail past the end."""
    horizon = 7 << frac
    exact = exact_correction(frac, horizon + 1)
    infinite = float("inf")

    # Fit every segment [b, e) with its best value and slope
    segment_error = {}
    segment_fit = {}
    for start in range(horizon):
        t = np.arange(horizon - start)
        errors = np.full(horizon - start, infinite)
        fits = [None] * (horizon - start)
        for shift_a, shift_b in slope_choices():
            target = exact[start:horizon].copy()
            if shift_a:
                target += t >> shift_a
            if shift_b:
                target += t >> shift_b
            high = np.maximum.accumulate(target)
            low = np.minimum.accumulate(target)
            value = np.round((high + low) / 2.0)
            error = np.maximum(high - value, value - low)
            for i in np.nonzero(error < errors)[0]:
                errors[i] = error[i]
                fits[i] = (int(value[i]), shift_a, shift_b)
        segment_error[start] = errors
        segment_fit[start] = fits

    # Split [0, end) into segments, minimizing the largest error
    best = {(0, 0): (0.0, None)}
    for count in range(1, segments + 1):
        for end in range(1, horizon + 1):
            choice = (infinite, None)
            for start in range(end):
                if (count - 1, start) not in best:
                    continue
                error = max(best[(count - 1, start)][0], segment_error[start][end - start - 1])
                if error < choice[0]:
                    choice = (error, start)
            if choice[1] is not None:
                best[(count, end)] = choice
    error, end = min((max(best[(segments, e)][0], exact[e]), e)
                     for e in range(1, horizon + 1) if (segments, e) in best)

    # Walk back through the chosen segments
    rows = []
    position = end
    for count in range(segments, 0, -1):
        start = best[(count, position)][1]
        rows.append((start,) + segment_fit[start][position - start - 1])
        position = start
    rows.reverse()
    table = numerics.MaxStarTable(
        end,
        tuple(r[0] for r in rows),
        tuple(r[1] for r in rows),
        tuple(r[2] for r in rows),
        tuple(r[3] for r in rows),
    )
    return table, error


def table_error(table, frac):
    exact = exact_correction(frac, table.end + 1)
    return float(np.max(np.abs(table.lut - exact)))


def print_table(table, frac):
    print(f"F = {frac}, end = {table.end}, largest error {table_error(table, frac):.3f} LSB")
    print("  segment  b_s  v_s  sa_s  sb_s")
    for s, row in enumerate(zip(table.breaks, table.values, table.shift_a, table.shift_b)):
        print("  {:7d} {:4d} {:4d} {:5d} {:5d}".format(s, *row))


# Acceptance figures


def run_study(frac, table, channel_name):
    source, gmi_points, purposes = CHANNELS[channel_name]
    print(f"channel: {channel_name}", flush=True)
    failed = False
    accuracy_rows = []
    gmi_rows = []
    for index, (name, profile, codes) in enumerate(cases()):
        start = time.time()
        total = None
        low = None
        for es_n0_db in ACCURACY_POINTS:
            point = measure.evaluate(profile, es_n0_db, SYMBOLS,
                                     seed_of(index, es_n0_db, purposes[0]),
                                     codes, 8, frac, table, source=source)
            total = point.accuracy if total is None else total.merge(point.accuracy)
            if es_n0_db <= LOW_SNR_DB:
                low = point.accuracy if low is None else low.merge(point.accuracy)
            print(f"  {name} {es_n0_db:2d} dB: {point.accuracy.fraction_within_one:.5%} within"
                  f" 1 LSB, worst {point.accuracy.worst:.3f} LSB, clipped z {point.z_clipped},"
                  f" w {point.w_clipped} of {SYMBOLS}", flush=True)
        accuracy_rows.append((name, total))
        if profile.order == 12:
            accuracy_rows.append((f"{name} to {LOW_SNR_DB} dB", low))
        failed |= not total.passes()

        for es_n0_db in gmi_points[name]:
            point = measure.evaluate(profile, es_n0_db, SYMBOLS,
                                     seed_of(index, es_n0_db, purposes[1]),
                                     codes, 8, frac, table, with_max_log=True, source=source)
            share = point.gmi_exact / profile.order
            in_range = 0.5 <= share <= 0.95
            gmi_rows.append((name, point, share))
            failed |= not in_range or abs(point.gmi_loss) > GMI_LIMIT
            print(f"  {name} {es_n0_db:2d} dB: GMI {point.gmi_exact:.4f} ({share:.1%} of m),"
                  f" loss {point.gmi_loss:+.4f}, rounding alone {point.rounding_loss:+.4f},"
                  f" max-log loss {point.max_log_loss:+.4f}"
                  + ("" if in_range else "  OUT OF RANGE"), flush=True)
        print(f"{name} done in {time.time() - start:.1f} s", flush=True)

    print()
    print(f"Accuracy on the {channel_name} channel, 8-bit LLRs, LSB 1/4,"
          " Es/N0 0 to 45 dB in 3 dB steps")
    print(f"  {'constellation':20s} {'unsaturated':>11s} {'within 1 LSB':>13s}"
          f" {'worst LSB':>9s} {'beyond 2':>8s} {'saturated':>9s} {'sign errors':>11s}")
    for name, total in accuracy_rows:
        print(f"  {name:20s} {total.unsaturated:11d} {total.fraction_within_one:13.4%}"
              f" {total.worst:9.3f} {total.beyond_two:8d} {total.saturated:9d}"
              f" {total.sign_errors:11d}")
    print()
    print(f"GMI on the {channel_name} channel in bits per symbol")
    print(f"  {'constellation':14s} {'Es/N0':>5s} {'exact':>8s} {'share':>6s}"
          f" {'loss':>8s} {'rounding':>8s} {'max-log loss':>12s}")
    for name, point, share in gmi_rows:
        print(f"  {name:14s} {point.es_n0_db:5d} {point.gmi_exact:8.4f} {share:6.1%}"
              f" {point.gmi_loss:8.4f} {point.rounding_loss:8.4f} {point.max_log_loss:12.4f}")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--search", action="store_true",
                        help="also search the minimax table for F = 5 to 7")
    parser.add_argument("--channel", choices=sorted(CHANNELS), action="append",
                        help="channel to study, repeatable (default: every channel)")
    args = parser.parse_args()

    frac = numerics.METRIC_FRAC
    table = numerics.DEFAULT_TABLE
    if args.search:
        for candidate in (5, 6, 7):
            print(f"searching the minimax table for F = {candidate}", flush=True)
            found, _ = search_table(candidate)
            print_table(found, candidate)
            if candidate == frac and found != table:
                print("note: the search result differs from the table in use")

    print("table in use")
    print_table(table, frac)
    print(f"max* correction at d = 0: {table.lut[0]} LSB, ln 2 = {math.log(2) * 2**frac:.2f} LSB")
    failed = False
    for channel_name in args.channel or list(CHANNELS):
        print()
        failed |= run_study(frac, table, channel_name)
    print()
    print("targets missed" if failed else "every target met")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
