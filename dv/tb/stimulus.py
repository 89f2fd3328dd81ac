# Symbol stimulus

import numpy as np

from iol_model import measure
from iol_model.constellations import named, psk, square_qam

Z_MIN = -(1 << 15)
Z_MAX = (1 << 15) - 1
W_MAX = (1 << 20) - 1


def channel_symbols(rng, points, count, es_n0_db=None):
    """Symbols of random labels through AWGN.

    Es/N0 is drawn from 0 to 45 dB by default, from the lower third more
    often, because there most LLRs stay below saturation.
    """
    if es_n0_db is None:
        es_n0_db = rng.uniform(0.0, 15.0) if rng.random() < 0.6 else rng.uniform(15.0, 45.0)
    snr = es_n0_db
    channel = measure.awgn(points, count, snr, rng.getrandbits(32))
    return list(zip(channel.z_i.tolist(), channel.z_q.tolist(), channel.w.tolist()))


def uniform_symbols(rng, count, z_limit=1 << 15, w_max=W_MAX):
    return [
        (rng.randrange(-z_limit, z_limit), rng.randrange(-z_limit, z_limit), rng.randint(0, w_max))
        for _ in range(count)
    ]


def mixed_symbols(rng, order, count):
    """Channel symbols at random Es/N0 mixed with symbols spread over the whole input range.

    About one symbol in eight has a log-uniform w and a z anywhere in
    [-8, 8), and one in sixteen sits on an input range limit.
    """
    points = square_qam(order)
    symbols = channel_symbols(rng, points, count)
    for index in range(count):
        draw = rng.random()
        if draw < 0.125:
            w = int(2.0 ** rng.uniform(0.0, 20.0)) & W_MAX
            symbols[index] = (rng.randint(Z_MIN, Z_MAX), rng.randint(Z_MIN, Z_MAX), w)
        elif draw < 0.1875:
            symbols[index] = (
                rng.choice((Z_MIN, Z_MAX, 0)),
                rng.choice((Z_MIN, Z_MAX, rng.randint(Z_MIN, Z_MAX))),
                rng.choice((0, 1, W_MAX, rng.randint(0, W_MAX))),
            )
    return symbols


def as_arrays(symbols):
    return tuple(np.array(column, dtype=np.int64) for column in zip(*symbols))


def full_bank(depth):
    """A constellation that fills a table bank of depth points, and its name."""
    names = {16: "16psk", 64: "64apsk", 128: "128apsk", 256: "256apsk"}
    if depth in names:
        return names[depth], named(names[depth])
    return f"{depth}psk", psk(depth)


def spread_symbols(rng, points, count):
    """Channel symbols whose w is log-uniform over the whole input range.

    The LLRs then reach every output magnitude, from below one LSB at
    s_out = -3 to far beyond saturation at s_out = 1.
    """
    symbols = channel_symbols(rng, points, count)
    return [(z_i, z_q, min(W_MAX, int(2.0 ** rng.uniform(0.0, 20.0)))) for z_i, z_q, _ in symbols]
