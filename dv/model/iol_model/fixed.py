"""Bit-exact fixed-point demapper"""

from dataclasses import dataclass
from functools import lru_cache
from math import isqrt

import numpy as np

from . import numerics
from .constellations import gray_inverse, label_bits

LEVEL_FRAC = 20
BRACKET_FRAC = 22
PRODUCT_SHIFT = 9
CHANNEL_FRAC = 26
NORM_SHIFT = 18
PRIOR_MIN = -127


@lru_cache(maxsize=None)
def level_amplitudes(height):
    """amp(B, i) and norm(B, i) for i = 0 .. L/2 - 1 of a square axis of height B.

    amp = round_half_away(c (2i + 1) 2^20) with c = 1/sqrt(2(M - 1)/3) is
    evaluated in integers: amp = floor(x + 1/2) with x^2 = 3 (2i+1)^2 2^40 / (2(M-1)).
    """
    size = 1 << height
    order = size * size
    amps = []
    norms = []
    for i in range(size // 2):
        numerator = 3 * (2 * i + 1) ** 2 << (2 * LEVEL_FRAC)
        denominator = 2 * (order - 1)
        amp = (isqrt(4 * numerator // denominator) + 1) // 2
        amps.append(amp)
        norms.append(amp * amp >> NORM_SHIFT)
    return tuple(amps), tuple(norms)


@lru_cache(maxsize=None)
def axis_levels(height):
    """Signed amplitude and norm of each leaf of an axis, indexed by Gray label."""
    size = 1 << height
    amps, norms = level_amplitudes(height)
    amplitude = np.zeros(size, dtype=np.int64)
    norm = np.zeros(size, dtype=np.int64)
    for label in range(size):
        raw = size - 1 - 2 * gray_inverse(label)
        index = (abs(raw) - 1) // 2
        amplitude[label] = amps[index] if raw > 0 else -amps[index]
        norm[label] = norms[index]
    return amplitude, norm


def table_norms(codes):
    """Norm of each table entry: floor((a_I^2 + a_Q^2) / 2^18)."""
    codes = np.asarray(codes, dtype=np.int64)
    return (codes[:, 0] * codes[:, 0] + codes[:, 1] * codes[:, 1]) >> NORM_SHIFT


def prior_codes(priors, count, bits):
    """Prior codes (count, bits) with -128 read as -127, zeros when absent."""
    if priors is None:
        return np.zeros((count, bits), dtype=np.int64)
    priors = np.asarray(priors, dtype=np.int64).reshape(count, bits)
    if np.any(priors < -128) or np.any(priors > 127):
        raise ValueError("prior codes are 8-bit signed")
    return np.maximum(priors, PRIOR_MIN)


def _prior_terms(codes, labels_count, shift_in, frac):
    # Weight each prior code by the sign of its label bit
    bits = codes.shape[-1]
    signs = 1 - 2 * label_bits(np.arange(labels_count), bits)
    exponent = frac + shift_in - 1
    if exponent < 0:
        raise ValueError("F + s_in - 1 must not be negative")
    return (codes @ signs.T) << exponent


def _channel(w, bracket, frac):
    return (w[:, None] * bracket) >> (CHANNEL_FRAC - frac)


def square_leaves(height, z_axis, w, codes, shift_in, frac):
    """Leaf metrics (N, 2^B) of one square axis."""
    amplitude, norm = axis_levels(height)
    bracket = ((z_axis[:, None] * amplitude[None, :]) >> PRODUCT_SHIFT) - norm[None, :]
    return _channel(w, bracket, frac) + _prior_terms(codes, 1 << height, shift_in, frac)


def table_leaves(order, z_i, z_q, w, codes, table, shift_in, frac):
    """Leaf metrics (N, M) of a table symbol, M = 2^order entries from table."""
    table = np.asarray(table, dtype=np.int64)[: 1 << order]
    if table.shape[0] != 1 << order:
        raise ValueError("the table holds fewer entries than the order needs")
    norm = table_norms(table)
    product = z_i[:, None] * table[None, :, 0] + z_q[:, None] * table[None, :, 1]
    bracket = (product >> PRODUCT_SHIFT) - norm[None, :]
    return _channel(w, bracket, frac) + _prior_terms(codes, 1 << order, shift_in, frac)


@dataclass
class Result:
    """Per symbol and bit: class sums, L, La, output value and codes."""

    a0: np.ndarray
    a1: np.ndarray
    llr: np.ndarray
    prior: np.ndarray
    value: np.ndarray
    code: np.ndarray
    saturated: np.ndarray


def _inputs(z_i, z_q, w):
    z_i = np.atleast_1d(np.asarray(z_i, dtype=np.int64))
    z_q = np.atleast_1d(np.asarray(z_q, dtype=np.int64))
    w = np.atleast_1d(np.asarray(w, dtype=np.int64))
    z_i, z_q, w = np.broadcast_arrays(z_i, z_q, w)
    low = -(1 << 15)
    high = (1 << 15) - 1
    if np.any((z_i < low) | (z_i > high)) or np.any((z_q < low) | (z_q > high)):
        raise ValueError("z codes are 16-bit signed")
    if np.any(w < 0) or np.any(w >= 1 << 20):
        raise ValueError("w codes are 20-bit unsigned")
    return z_i.copy(), z_q.copy(), w.copy()


def class_sums(profile, z_i, z_q, w, priors=None, table=None, frac=None, maxstar_table=None):
    """(A0, A1) arrays (N, m) and the prior codes (N, m)."""
    frac = numerics.METRIC_FRAC if frac is None else frac
    z_i, z_q, w = _inputs(z_i, z_q, w)
    count = z_i.shape[0]
    bits = profile.order
    codes = prior_codes(priors, count, bits)

    if not profile.table:
        # Fold the I and Q axes separately
        if bits % 2 or bits < 2:
            raise ValueError("square QAM needs an even order")
        height = bits // 2
        pairs_i = numerics.fold_groups(
            square_leaves(height, z_i, w, codes[:, :height], profile.shift_in, frac),
            profile.max_log,
            maxstar_table,
        )
        pairs_q = numerics.fold_groups(
            square_leaves(height, z_q, w, codes[:, height:], profile.shift_in, frac),
            profile.max_log,
            maxstar_table,
        )
        pairs = np.concatenate([pairs_i, pairs_q], axis=1)
    else:
        leaves = table_leaves(bits, z_i, z_q, w, codes, table, profile.shift_in, frac)
        if bits <= 6:
            pairs = numerics.fold_groups(leaves, profile.max_log, maxstar_table)
        else:
            # Fold each 64-point pass, then accumulate across passes
            passes = 1 << (bits - 6)
            groups = leaves.reshape(count, passes, 64)
            local = numerics.fold_groups(groups, profile.max_log, maxstar_table)
            roots = numerics.root_groups(groups, profile.max_log, maxstar_table)
            pairs = numerics.fold_passes_array(roots, local, profile.max_log, maxstar_table)
    return pairs[..., 0], pairs[..., 1], codes


def demap(
    profile,
    z_i,
    z_q,
    w,
    priors=None,
    table=None,
    llr_width=8,
    frac=None,
    maxstar_table=None,
):
    """Bit-exact demapping of N symbols.

    z_i, z_q and w are the input codes, priors the (N, m) prior codes or None
    for zeros, table the (M, 2) table codes for table profiles.
    """
    frac = numerics.METRIC_FRAC if frac is None else frac
    a0, a1, codes = class_sums(profile, z_i, z_q, w, priors, table, frac, maxstar_table)
    llr = a0 - a1
    prior = codes << (frac + profile.shift_in)
    value = llr - prior if profile.extrinsic else llr
    code, saturated = numerics.output_codes(value, profile.shift_out, llr_width, frac)
    return Result(a0, a1, llr, prior, value, code, saturated)
