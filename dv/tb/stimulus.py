# Symbol stimulus

import numpy as np

from iol_model import measure
from iol_model.constellations import square_qam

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
