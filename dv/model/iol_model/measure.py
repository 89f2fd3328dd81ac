"""Channel generation and target figures"""

import math
from dataclasses import dataclass

import numpy as np

from . import double, fixed
from .constellations import label_bits, square_qam, table_points

Z_LIMIT = 1 << 15
W_LIMIT = (1 << 20) - 1


def quantize_z(values):
    codes = np.round(np.asarray(values, dtype=np.float64) * (1 << double.Z_FRAC))
    return np.clip(codes, -Z_LIMIT, Z_LIMIT - 1).astype(np.int64)


def quantize_w(values):
    codes = np.round(np.asarray(values, dtype=np.float64) * (1 << double.W_FRAC))
    return np.clip(codes, 0, W_LIMIT).astype(np.int64)


@dataclass
class Channel:
    labels: np.ndarray
    z_i: np.ndarray
    z_q: np.ndarray
    w: np.ndarray
    z_clipped: np.ndarray = None
    w_clipped: np.ndarray = None

    @property
    def z_clip_count(self):
        return int(np.count_nonzero(self.z_clipped))

    @property
    def w_clip_count(self):
        return int(np.count_nonzero(self.w_clipped))


def quantized_channel(labels, z, w):
    """Channel of z and w quantized to the port formats, with the symbols that saturated."""
    z = np.asarray(z, dtype=np.complex128)
    w = np.asarray(w, dtype=np.float64)

    # Flag codes beyond the port ranges before they are clipped
    raw = np.round(np.stack([z.real, z.imag]) * (1 << double.Z_FRAC))
    z_clipped = np.any((raw < -Z_LIMIT) | (raw > Z_LIMIT - 1), axis=0)
    w_clipped = np.round(w * (1 << double.W_FRAC)) > W_LIMIT

    return Channel(
        labels,
        quantize_z(z.real),
        quantize_z(z.imag),
        quantize_w(w),
        z_clipped,
        w_clipped,
    )


def awgn(points, count, es_n0_db, seed):
    """Random labels through AWGN at Es/N0 (unit-energy points), quantized inputs."""
    rng = np.random.default_rng(seed)
    points = np.asarray(points, dtype=np.complex128)
    labels = rng.integers(0, len(points), count)
    n0 = 10.0 ** (-es_n0_db / 10.0)
    noise = rng.standard_normal((count, 2)) * math.sqrt(n0 / 2.0)
    received = points[labels] + noise[:, 0] + 1j * noise[:, 1]
    return quantized_channel(labels, received, np.full(count, 1.0 / n0))


def profile_points(profile, table=None):
    """Points that the channel transmits for a profile."""
    if profile.table:
        return table_points(np.asarray(table)[: 1 << profile.order])
    return square_qam(profile.order)


@dataclass
class Accuracy:
    total: int
    unsaturated: int
    within_one: int
    beyond_two: int
    worst: float
    saturated: int
    sign_errors: int

    @property
    def fraction_within_one(self):
        return self.within_one / self.unsaturated if self.unsaturated else 1.0

    def passes(self):
        return self.fraction_within_one >= 0.999 and self.beyond_two == 0 and self.sign_errors == 0

    def merge(self, other):
        return Accuracy(
            self.total + other.total,
            self.unsaturated + other.unsaturated,
            self.within_one + other.within_one,
            self.beyond_two + other.beyond_two,
            max(self.worst, other.worst),
            self.saturated + other.saturated,
            self.sign_errors + other.sign_errors,
        )


def accuracy(codes, saturated, exact, shift_out):
    """Compare output codes with exact values (LLR units) scaled to the output LSB."""
    codes = np.asarray(codes).reshape(-1)
    saturated = np.asarray(saturated, dtype=bool).reshape(-1)
    scaled = np.asarray(exact, dtype=np.float64).reshape(-1) / 2.0**shift_out
    error = np.abs(codes - scaled)[~saturated]
    signs = np.sign(codes[saturated]) != np.sign(scaled[saturated])
    return Accuracy(
        total=codes.size,
        unsaturated=int(error.size),
        within_one=int(np.count_nonzero(error <= 1.0)),
        beyond_two=int(np.count_nonzero(error > 2.0)),
        worst=float(error.max()) if error.size else 0.0,
        saturated=int(np.count_nonzero(saturated)),
        sign_errors=int(np.count_nonzero(signs)),
    )


def gmi(llrs, labels, bits):
    """Sum over bits of 1 - E[log2(1 + exp(-(1 - 2b) L))] in bits per symbol."""
    llrs = np.asarray(llrs, dtype=np.float64).reshape(-1, bits)
    signs = 1 - 2 * label_bits(labels, bits)
    penalty = np.logaddexp(0.0, -signs * llrs) / math.log(2.0)
    return float(np.sum(1.0 - penalty.mean(axis=0)))


def round_to_codes(values, shift_out, llr_width):
    """Exact values rounded half away from zero to the output LSB and saturated."""
    scaled = np.abs(np.asarray(values, dtype=np.float64)) / 2.0**shift_out
    limit = (1 << (llr_width - 1)) - 1
    return np.sign(values) * np.minimum(np.floor(scaled + 0.5), limit)


@dataclass
class Point:
    es_n0_db: float
    accuracy: Accuracy
    gmi_exact: float
    gmi_hardware: float
    gmi_max_log: float
    gmi_rounded: float = float("nan")
    z_clipped: int = 0
    w_clipped: int = 0

    @property
    def gmi_loss(self):
        return self.gmi_exact - self.gmi_hardware

    @property
    def rounding_loss(self):
        return self.gmi_exact - self.gmi_rounded

    @property
    def max_log_loss(self):
        return self.gmi_exact - self.gmi_max_log


def evaluate(
    profile,
    es_n0_db,
    count,
    seed,
    table=None,
    llr_width=8,
    frac=None,
    maxstar_table=None,
    with_max_log=False,
    source=awgn,
):
    """Accuracy and GMI of the bit-exact model against the double model at one point.

    source(points, count, es_n0_db, seed) draws the channel, AWGN by default.
    """
    channel = source(profile_points(profile, table), count, es_n0_db, seed)
    result = fixed.demap(
        profile,
        channel.z_i,
        channel.z_q,
        channel.w,
        table=table,
        llr_width=llr_width,
        frac=frac,
        maxstar_table=maxstar_table,
    )
    exact = double.demap(profile, channel.z_i, channel.z_q, channel.w, table=table, exact=True)
    figures = accuracy(result.code, result.saturated, exact, profile.shift_out)
    gmi_exact = gmi(exact, channel.labels, profile.order)
    gmi_hardware = gmi(result.code * 2.0**profile.shift_out, channel.labels, profile.order)
    rounded = round_to_codes(exact, profile.shift_out, llr_width)
    gmi_rounded = gmi(rounded * 2.0**profile.shift_out, channel.labels, profile.order)
    gmi_max_log = float("nan")
    if with_max_log:
        approx = double.demap(
            profile, channel.z_i, channel.z_q, channel.w, table=table, exact=False
        )
        gmi_max_log = gmi(approx, channel.labels, profile.order)
    return Point(
        es_n0_db,
        figures,
        gmi_exact,
        gmi_hardware,
        gmi_max_log,
        gmi_rounded,
        channel.z_clip_count,
        channel.w_clip_count,
    )
