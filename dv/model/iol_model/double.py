"""Double-precision reference demapper"""

import math

import numpy as np

from .constellations import label_bits, pam_levels, table_points
from .fixed import PRIOR_MIN

Z_FRAC = 12
W_FRAC = 4


def _log_sum_exp(values, axis):
    top = np.max(values, axis=axis, keepdims=True)
    top = np.where(np.isfinite(top), top, 0.0)
    total = np.log(np.sum(np.exp(values - top), axis=axis, keepdims=True)) + top
    return np.squeeze(total, axis=axis)


def _class_llrs(metrics, bits, exact):
    # Subtract the class-1 sum from the class-0 sum of every bit
    size = metrics.shape[-1]
    labels = label_bits(np.arange(size), bits)
    out = np.empty(metrics.shape[:-1] + (bits,))
    for k in range(bits):
        zero = metrics[..., labels[:, k] == 0]
        one = metrics[..., labels[:, k] == 1]
        if exact:
            out[..., k] = _log_sum_exp(zero, -1) - _log_sum_exp(one, -1)
        else:
            out[..., k] = np.max(zero, axis=-1) - np.max(one, axis=-1)
    return out


def prior_llrs(profile, priors, count):
    """La_k = code * 2^s_in as floats, zeros when absent."""
    bits = profile.order
    if priors is None:
        return np.zeros((count, bits))
    codes = np.maximum(np.asarray(priors, dtype=np.int64).reshape(count, bits), PRIOR_MIN)
    return codes * 2.0**profile.shift_in


def _prior_metric(la, bits):
    signs = 1 - 2 * label_bits(np.arange(1 << bits), bits)
    return la @ signs.T / 2.0


def square_axis(order):
    """Exact amplitudes of a square axis by label."""
    scale = math.sqrt(2.0 * ((1 << order) - 1) / 3.0)
    return pam_levels(1 << (order // 2)) / scale


def points_llrs(z, w, points, la, exact=True):
    """LLRs (N, m) of complex z against complex points indexed by label."""
    bits = len(points).bit_length() - 1
    metric = -w[:, None] * np.abs(z[:, None] - points[None, :]) ** 2
    metric = metric + _prior_metric(la, bits)
    return _class_llrs(metric, bits, exact)


def demap_values(profile, z, w, priors=None, table=None, exact=None, per_axis=True):
    """Posterior L and the prior La (N, m) for real z (complex) and w.

    Square profiles use the exact level formula, tables the quantized codes.
    exact defaults to the profile's max* or max-log choice.
    """
    z = np.atleast_1d(np.asarray(z, dtype=np.complex128))
    w = np.broadcast_to(np.atleast_1d(np.asarray(w, dtype=np.float64)), z.shape)
    exact = (not profile.max_log) if exact is None else exact
    count = z.shape[0]
    bits = profile.order
    la = prior_llrs(profile, priors, count)

    if profile.table:
        points = table_points(np.asarray(table)[: 1 << bits])
        return points_llrs(z, w, points, la, exact), la

    height = bits // 2
    levels = square_axis(bits)
    if not per_axis:
        points = (levels[:, None] + 1j * levels[None, :]).reshape(-1)
        return points_llrs(z, w, points, la, exact), la

    # Demap each axis as a PAM with its own bits
    llr = np.empty((count, bits))
    for axis, component in enumerate((z.real, z.imag)):
        own = la[:, axis * height : (axis + 1) * height]
        metric = -w[:, None] * (component[:, None] - levels[None, :]) ** 2
        metric = metric + _prior_metric(own, height)
        llr[:, axis * height : (axis + 1) * height] = _class_llrs(metric, height, exact)
    return llr, la


def demap(profile, z_i, z_q, w, priors=None, table=None, exact=None, per_axis=True):
    """Reference output values (L or E, N x m) from the input codes, in LLR units."""
    z = (np.asarray(z_i, dtype=np.float64) + 1j * np.asarray(z_q, dtype=np.float64)) / (
        1 << Z_FRAC
    )
    w = np.asarray(w, dtype=np.float64) / (1 << W_FRAC)
    llr, la = demap_values(profile, z, w, priors, table, exact, per_axis)
    return llr - la if profile.extrinsic else llr
