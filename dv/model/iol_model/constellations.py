"""Constellations and table quantization"""

import math

import numpy as np

TABLE_FRAC = 20
TABLE_WIDTH = 22


def gray(n):
    return n ^ (n >> 1)


def gray_inverse(g):
    n = 0
    while g:
        n ^= g
        g >>= 1
    return n


def label_bits(labels, m):
    """Bits of each label, most significant first: array (..., m) of 0/1."""
    labels = np.asarray(labels, dtype=np.int64)
    shifts = np.arange(m - 1, -1, -1, dtype=np.int64)
    return (labels[..., None] >> shifts) & 1


def normalize(points):
    points = np.asarray(points, dtype=np.complex128)
    return points / math.sqrt(np.mean(np.abs(points) ** 2))


def pam_levels(size):
    """Raw odd amplitudes of a Gray-labeled PAM axis, indexed by label."""
    return np.array([size - 1 - 2 * gray_inverse(g) for g in range(size)], dtype=np.int64)


def square_qam(m):
    """Gray square QAM of 2^m points, unit energy, indexed by label."""
    if m < 2 or m % 2:
        raise ValueError("square QAM needs an even m of at least 2")
    side = 1 << (m // 2)
    raw = pam_levels(side).astype(np.float64)
    scale = math.sqrt(2.0 * ((1 << m) - 1) / 3.0)
    labels = np.arange(1 << m)
    return (raw[labels // side] + 1j * raw[labels % side]) / scale


def psk(size, phase=None):
    """Gray-labeled PSK, unit energy, first point at angle phase (default pi/size)."""
    phase = math.pi / size if phase is None else phase
    return np.array(
        [np.exp(1j * (2.0 * math.pi * gray_inverse(g) / size + phase)) for g in range(size)]
    )


def apsk(rings, per_ring, radii=None):
    """APSK with rings x per_ring points.

    The label is the Gray ring bits followed by the Gray phase bits, so both
    neighbours in phase and in radius differ in one bit. Radii default to
    sqrt(r + 1/2), which gives rings of about equal area.
    """
    if radii is None:
        radii = [math.sqrt(r + 0.5) for r in range(rings)]
    phase_bits = per_ring.bit_length() - 1
    points = []
    for label in range(rings * per_ring):
        ring = gray_inverse(label >> phase_bits)
        step = gray_inverse(label & (per_ring - 1))
        offset = math.pi / per_ring * (ring % 2)
        points.append(radii[ring] * np.exp(1j * (2.0 * math.pi * step / per_ring + offset)))
    return normalize(points)


def apsk64():
    return apsk(4, 16, [1.0, 2.0, 3.0, 4.0])


def apsk128():
    return apsk(4, 32)


def apsk256():
    return apsk(8, 32)


def named(name):
    """Constellations of the tests by name."""
    table = {
        "bpsk": lambda: psk(2, 0.0),
        "qpsk": lambda: square_qam(2),
        "8psk": lambda: psk(8),
        "16psk": lambda: psk(16),
        "16qam": lambda: square_qam(4),
        "64qam": lambda: square_qam(6),
        "64apsk": apsk64,
        "128apsk": apsk128,
        "256apsk": apsk256,
        "256qam": lambda: square_qam(8),
        "1024qam": lambda: square_qam(10),
        "4096qam": lambda: square_qam(12),
    }
    return table[name]()


def round_half_away(values):
    values = np.asarray(values, dtype=np.float64)
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def quantize_table(points):
    """Table codes (M, 2) of int64: 22-bit I and Q with 20 fraction bits."""
    points = np.asarray(points, dtype=np.complex128)
    low = -(1 << (TABLE_WIDTH - 1))
    high = (1 << (TABLE_WIDTH - 1)) - 1
    codes = np.stack(
        [
            round_half_away(points.real * (1 << TABLE_FRAC)),
            round_half_away(points.imag * (1 << TABLE_FRAC)),
        ],
        axis=-1,
    )
    return np.clip(codes, low, high).astype(np.int64)


def table_points(codes):
    """Complex points that the hardware sees for table codes (M, 2)."""
    codes = np.asarray(codes, dtype=np.int64)
    return (codes[:, 0] + 1j * codes[:, 1]) / float(1 << TABLE_FRAC)
