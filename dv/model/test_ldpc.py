"""Checks of the LDPC decoder model and the iterative loop"""

import numpy as np
import pytest

from iol_model import ldpc, loop
from iol_model.config import Profile
from iol_model.constellations import quantize_table

RNG_SEED = 20261221
CODES = ("1/2", "3/4")

SP_PROFILE = Profile(order=3, table=True, iterative=True, extrinsic=True, shift_in=-2, shift_out=-2)
SP_TABLE = quantize_table(loop.set_partitioned_psk(8))
SP_POINTS = loop.model_points(SP_PROFILE, SP_TABLE)
SP_ES_N0_DB = 6.5
PASSES = 4
MARGIN_DB = 0.25


def bpsk_llrs(rng, codewords, es_n0_db):
    n0 = 10.0 ** (-es_n0_db / 10.0)
    received = 1.0 - 2.0 * codewords + rng.standard_normal(codewords.shape) * np.sqrt(n0 / 2.0)
    return 4.0 * received / n0


def reference_decode(code, channel, iterations, normalization):
    """Layered normalized min-sum, one check and one bit at a time."""
    posterior = np.array(channel, dtype=np.float64)
    layers = [code.layer_indices(row) for row in range(code.rows)]
    messages = [np.zeros(indices.shape) for indices in layers]
    for _ in range(iterations):
        for layer, indices in enumerate(layers):
            for check in range(code.lifting):
                bits = indices[:, check]
                incoming = [posterior[bit] - messages[layer][j, check] for j, bit in enumerate(bits)]
                for j, bit in enumerate(bits):
                    others = [value for i, value in enumerate(incoming) if i != j]
                    sign = np.prod([-1.0 if value < 0 else 1.0 for value in others])
                    update = normalization * sign * min(abs(value) for value in others)
                    posterior[bit] = incoming[j] + update
                    messages[layer][j, check] = update
    return posterior


@pytest.mark.parametrize("name", CODES)
def test_code_structure(name):
    code = ldpc.named_code(name)
    print(f"code {name}: base {code.base.shape}, lifting {code.lifting}, {code.length} bits")
    assert code.length == 2304
    assert code.rate == pytest.approx(ldpc.RATES[name][0])
    matrix = code.parity_matrix().astype(np.int64)

    # Two checks never share more than one bit, so the graph has no 4-cycle
    overlap = matrix @ matrix.T
    np.fill_diagonal(overlap, 0)
    assert overlap.max() <= 1

    # The same seed gives the same code
    assert np.array_equal(code.base, ldpc.named_code(name).base)


@pytest.mark.parametrize("name", CODES)
def test_encoder(name):
    code = ldpc.named_code(name)
    rng = np.random.default_rng(RNG_SEED)
    info = rng.integers(0, 2, (6, code.info_length)).astype(np.uint8)
    codewords = code.encode(info)
    print(f"code {name}: checking {len(codewords)} codewords against the full parity-check matrix")
    assert np.array_equal(codewords[:, : code.info_length], info)
    checks = code.parity_matrix().astype(np.int64) @ codewords.T.astype(np.int64)
    assert not np.any(checks % 2)
    assert not np.any(code.syndrome(codewords))


def test_decoder_matches_reference():
    code = ldpc.build_code(0.5, lifting=16, columns=8, degree=3, seed=5)
    rng = np.random.default_rng(RNG_SEED + 1)
    info = rng.integers(0, 2, (2, code.info_length)).astype(np.uint8)
    channel = bpsk_llrs(rng, code.encode(info), 1.0)
    decoder = ldpc.LayeredDecoder(code, iterations=3)
    decoded = decoder.decode(channel)
    print("comparing the vectorized decoder with a scalar one on a 128-bit code")
    for row in range(len(channel)):
        expected = reference_decode(code, channel[row], 3, ldpc.NORMALIZATION)
        assert np.allclose(decoded.posterior[row], expected, rtol=0, atol=1e-9)
    assert np.allclose(decoded.extrinsic, decoded.posterior - channel)


@pytest.mark.parametrize("name, es_n0_db", [("1/2", 0.5), ("3/4", 2.5)])
def test_decoder_corrects_noise(name, es_n0_db):
    code = ldpc.named_code(name)
    rng = np.random.default_rng(RNG_SEED + 3)
    info = rng.integers(0, 2, (4, code.info_length)).astype(np.uint8)
    codewords = code.encode(info)
    channel = bpsk_llrs(rng, codewords, es_n0_db)
    raw = int(np.count_nonzero((channel < 0) != codewords))
    decoded = ldpc.LayeredDecoder(code).decode(channel)
    left = int(np.count_nonzero(decoded.hard != codewords))
    print(f"code {name}, BPSK at {es_n0_db} dB: {raw} channel errors, {left} after decoding")
    assert raw > 100
    assert left == 0


def test_interleaver():
    interleaver = ldpc.Interleaver(2304, 3)
    values = np.arange(2 * 2304).reshape(2, 2304)
    assert np.array_equal(np.sort(interleaver.order), np.arange(2304))
    assert np.array_equal(interleaver.to_decoder(interleaver.to_demapper(values)), values)
    assert np.array_equal(interleaver.to_demapper(values)[:, 10], values[:, interleaver.order[10]])
    assert not np.array_equal(interleaver.order, ldpc.Interleaver(2304, 4).order)


def test_prior_codes():
    values = np.array([0.125, -0.125, 0.124, 31.75, 31.9, -40.0, 1e9, -1e9, -0.375])
    codes = loop.prior_codes(values, -2)
    assert codes.tolist() == [1, -1, 0, 127, 127, -127, 127, -127, -2]
    assert loop.prior_codes(np.array([3.0, -3.0]), 1).tolist() == [2, -2]


def test_labels_follow_the_interleaver():
    link = loop.Link("1/2", SP_POINTS, 60.0, 2, RNG_SEED)
    bits = link.to_demapper(link.codewords)
    weights = 1 << np.arange(link.bits - 1, -1, -1)
    assert np.array_equal(link.channel.labels, bits @ weights)

    # At 60 dB the received symbol is the transmitted point
    z = (link.channel.z_i + 1j * link.channel.z_q) / 4096.0
    nearest = np.argmin(np.abs(z[:, None] - link.points[None, :]), axis=1)
    assert np.array_equal(nearest, link.channel.labels)


def set_partitioned_loops(seed):
    link = loop.Link("1/2", SP_POINTS, SP_ES_N0_DB, 3, seed)
    fixed = loop.run_fixed(link, SP_PROFILE, PASSES, table=SP_TABLE)
    double = loop.run_double(link, SP_PROFILE, PASSES, table=SP_TABLE)
    return link, fixed, double


@pytest.mark.parametrize("seed", [1, 2])
def test_set_partitioned_loop_converges(seed):
    link, fixed, double = set_partitioned_loops(seed)
    better, worse = loop.window("1/2", SP_POINTS, SP_ES_N0_DB, 3, seed, SP_PROFILE, PASSES, MARGIN_DB, table=SP_TABLE)
    print(f"8-PSK set partitioning, seed {seed}: bit-exact {fixed.errors}, double {double.errors}, window {better} to {worse}")
    assert fixed.errors[-1] < fixed.errors[0]
    assert double.errors[-1] < double.errors[0]
    assert better <= fixed.errors[-1] <= worse


@pytest.mark.parametrize("fault", ["reversed bits", "priors of the previous symbol", "negated priors"])
def test_window_rejects_broken_priors(fault):
    seed = 1
    link, _, _ = set_partitioned_loops(seed)
    better, worse = loop.window("1/2", SP_POINTS, SP_ES_N0_DB, 3, seed, SP_PROFILE, PASSES, MARGIN_DB, table=SP_TABLE)
    broken = loop.OuterLoop(link)
    for _ in range(PASSES):
        priors = broken.priors()
        if fault == "reversed bits":
            priors = priors[:, ::-1]
        elif fault == "priors of the previous symbol":
            priors = np.roll(priors, 1, axis=0)
        else:
            priors = -priors
        codes = loop.prior_codes(priors, SP_PROFILE.shift_in)
        output = loop.fixed_pass(link, SP_PROFILE, codes, SP_TABLE)
        broken.absorb(output * 2.0**SP_PROFILE.shift_out)
    print(f"{fault}: {broken.errors}, window {better} to {worse}")
    assert not better <= broken.errors[-1] <= worse
