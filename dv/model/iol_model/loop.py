"""Iterative demapping and decoding"""

import math

import numpy as np

from . import double, fixed, measure
from .constellations import round_half_away, square_qam, table_points
from .ldpc import Interleaver, LayeredDecoder, named_code

PRIOR_LIMIT = 127
INTERLEAVER_SEED = 0x5EED


def set_partitioned_psk(size):
    """PSK with natural labels, the set-partitioning labelling, unit energy."""
    angles = 2.0 * math.pi * np.arange(size) / size + math.pi / size
    return np.exp(1j * angles)


def labelled_awgn(points, labels, es_n0_db, rng):
    """Given labels through AWGN at Es/N0, quantized to the input codes."""
    points = np.asarray(points, dtype=np.complex128)
    labels = np.asarray(labels, dtype=np.int64)
    n0 = 10.0 ** (-es_n0_db / 10.0)
    noise = rng.standard_normal((labels.size, 2)) * math.sqrt(n0 / 2.0)
    received = points[labels] + noise[:, 0] + 1j * noise[:, 1]
    w = np.full(labels.size, 1.0 / n0)
    return measure.Channel(
        labels,
        measure.quantize_z(received.real),
        measure.quantize_z(received.imag),
        measure.quantize_w(w),
    )


def prior_codes(values, shift_in):
    """LLRs as 8-bit prior codes at LSB 2^s_in, rounded half away from zero and saturated."""
    codes = round_half_away(np.asarray(values, dtype=np.float64) / 2.0**shift_in)
    return np.clip(codes, -PRIOR_LIMIT, PRIOR_LIMIT).astype(np.int64)


class Link:
    """Random codewords through the interleaver, the labelling and the channel.

    Every codeword uses the same interleaver, and demapper bit k of symbol s
    of a codeword is demapper position s * m + k.
    """

    def __init__(self, code_name, points, es_n0_db, codewords, seed):
        self.code = named_code(code_name)
        self.points = np.asarray(points, dtype=np.complex128)
        self.bits = len(points).bit_length() - 1
        if self.code.length % self.bits:
            raise ValueError(f"{self.code.length} code bits do not fill {self.bits}-bit symbols")
        self.es_n0_db = es_n0_db
        self.interleaver = Interleaver(self.code.length, INTERLEAVER_SEED)
        rng = np.random.default_rng(seed)
        self.info = rng.integers(0, 2, (codewords, self.code.info_length)).astype(np.uint8)
        self.codewords = self.code.encode(self.info)

        # Map the interleaved bits, most significant label bit first
        mapped = self.interleaver.to_demapper(self.codewords).reshape(-1, self.bits)
        weights = 1 << np.arange(self.bits - 1, -1, -1)
        labels = mapped.astype(np.int64) @ weights
        self.channel = labelled_awgn(self.points, labels, es_n0_db, rng)

    @property
    def codeword_count(self):
        return self.info.shape[0]

    @property
    def symbols_per_codeword(self):
        return self.code.length // self.bits

    def symbols(self):
        """Input codes (z_i, z_q, w) of every symbol, codeword by codeword."""
        channel = self.channel
        return list(zip(channel.z_i.tolist(), channel.z_q.tolist(), channel.w.tolist()))

    def to_demapper(self, values):
        """Per-codeword code-bit values (B, n) as demapper values (B * n / m, m)."""
        return self.interleaver.to_demapper(values).reshape(-1, self.bits)

    def to_decoder(self, values):
        return self.interleaver.to_decoder(np.asarray(values).reshape(self.codeword_count, -1))


class OuterLoop:
    """Decoder side of the loop: takes demapper extrinsic LLRs, returns priors."""

    def __init__(self, link, iterations=20):
        self.link = link
        self.decoder = LayeredDecoder(link.code, iterations)
        self.extrinsic = np.zeros(link.codewords.shape)
        self.channel_errors = []
        self.errors = []

    def priors(self):
        """The decoder's extrinsic LLRs in demapper order (symbols, m)."""
        return self.link.to_demapper(self.extrinsic)

    def absorb(self, llrs):
        """Decode one pass of demapper extrinsic LLRs (symbols, m) and keep the decoder's extrinsic."""
        link = self.link
        channel = link.to_decoder(llrs)
        self.channel_errors.append(int(np.count_nonzero((channel < 0) != link.codewords)))
        decoded = self.decoder.decode(channel)
        info = decoded.hard[:, : link.code.info_length]
        self.errors.append(int(np.count_nonzero(info != link.info)))
        self.extrinsic = decoded.extrinsic

    @property
    def info_bits(self):
        return self.link.info.size

    def bit_error_rates(self):
        return [errors / self.info_bits for errors in self.errors]


def _complex_inputs(channel):
    z = (channel.z_i + 1j * channel.z_q) / float(1 << double.Z_FRAC)
    return z, channel.w / float(1 << double.W_FRAC)


def double_extrinsic(channel, points, priors):
    """Exact extrinsic LLRs of the quantized inputs against points, with real-valued priors."""
    z, w = _complex_inputs(channel)
    return double.points_llrs(z, w, points, priors, exact=True) - priors


def model_points(profile, table=None):
    """Points the demapper sees: the exact square levels or the quantized table."""
    if profile.table:
        return table_points(np.asarray(table)[: 1 << profile.order])
    return square_qam(profile.order)


def run_double(link, profile, passes, iterations=20, table=None):
    """The loop on the double-precision demapper, with unquantized LLRs both ways."""
    loop = OuterLoop(link, iterations)
    points = model_points(profile, table)
    for _ in range(passes):
        loop.absorb(double_extrinsic(link.channel, points, loop.priors()))
    return loop


def window(code_name, points, es_n0_db, codewords, seed, profile, passes, margin_db, iterations=20, table=None):
    """Errors after the last pass of the double loop at Es/N0 + margin and at Es/N0 - margin.

    Both links carry the same information bits and the same noise samples,
    scaled to their own Es/N0.
    """
    edges = []
    for offset in (margin_db, -margin_db):
        link = Link(code_name, points, es_n0_db + offset, codewords, seed)
        edges.append(run_double(link, profile, passes, iterations, table).errors[-1])
    return tuple(edges)


def fixed_pass(link, profile, codes, table=None, llr_width=8):
    """Output codes of one pass of the bit-exact model with the given prior codes."""
    channel = link.channel
    return fixed.demap(
        profile, channel.z_i, channel.z_q, channel.w, codes, table, llr_width
    ).code


def run_fixed(link, profile, passes, iterations=20, table=None, llr_width=8):
    """The loop on the bit-exact model, with prior and output codes as at the ports."""
    loop = OuterLoop(link, iterations)
    for _ in range(passes):
        codes = prior_codes(loop.priors(), profile.shift_in)
        output = fixed_pass(link, profile, codes, table, llr_width)
        loop.absorb(output * 2.0**profile.shift_out)
    return loop

