"""Flat Rayleigh fading and one-tap equalizer"""

import math
from functools import partial

import numpy as np

from .measure import quantized_channel


def complex_normal(rng, count):
    """Circular complex Gaussian samples of unit power."""
    return (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * math.sqrt(0.5)


def correlation(coherence):
    """Gauss-Markov coefficient whose autocorrelation falls to 1/2 after coherence symbols."""
    return 0.5 ** (1.0 / coherence)


def gains(rng, count, coherence=None):
    """Rayleigh gains h of unit mean power.

    Without coherence every symbol gets a fresh h. With it, h is a
    first-order Gauss-Markov process, stationary from the first symbol, whose
    autocorrelation E[h(n) h*(n+k)] is 1/2 at k = coherence symbols.
    """
    draws = complex_normal(rng, count)
    if coherence is None:
        return draws

    # Filter the innovations, keeping the power at one
    rho = correlation(coherence)
    innovation = math.sqrt(1.0 - rho * rho)
    out = np.empty(count, dtype=np.complex128)
    state = 0j
    for index, draw in enumerate(draws):
        state = draw if index == 0 else rho * state + innovation * draw
        out[index] = state
    return out


def equalize(labels, received, gain, n0):
    """One-tap equalizer output z = y h*/|h|^2 and w = |h|^2/N0 at the port formats.

    A symbol with h = 0 gets z = 0 and w = 0 instead of an infinite z, so it
    gives all-zero LLRs.
    """
    received = np.asarray(received, dtype=np.complex128)
    gain = np.asarray(gain, dtype=np.complex128)
    power = np.abs(gain) ** 2
    z = np.zeros_like(received)
    faded = power > 0.0
    z[faded] = received[faded] * np.conj(gain[faded]) / power[faded]
    return quantized_channel(np.asarray(labels), z, power / n0)


def rayleigh(points, count, es_n0_db, seed, coherence=None):
    """Random labels through flat Rayleigh fading at average Es/N0, equalized and quantized."""
    rng = np.random.default_rng(seed)
    points = np.asarray(points, dtype=np.complex128)
    labels = rng.integers(0, len(points), count)
    gain = gains(rng, count, coherence)
    n0 = 10.0 ** (-es_n0_db / 10.0)
    noise = complex_normal(rng, count) * math.sqrt(n0)
    return equalize(labels, gain * points[labels] + noise, gain, n0)


def slow_rayleigh(coherence):
    """A channel source of the measure.awgn signature with a Gauss-Markov h."""
    return partial(rayleigh, coherence=coherence)
