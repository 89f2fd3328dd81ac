"""Fast checks of the reference model"""

import math

import numpy as np
import pytest

from iol_model import channel, constellations, double, fixed, measure, numerics, regs, stream
from iol_model.config import Cfg, Profile, profile_word_legal, reset_profile

RNG_SEED = 20261220

EXAMPLE_LLRS = (6.4962, -1.6772, -2.5340, -5.5463)


def lsb_error(result, exact, shift_out):
    return np.abs(result.code - np.asarray(exact) / 2.0**shift_out)


def random_inputs(rng, count, z_span=1.6, w_high=2000.0):
    z_i = measure.quantize_z(rng.uniform(-z_span, z_span, count))
    z_q = measure.quantize_z(rng.uniform(-z_span, z_span, count))
    w = measure.quantize_w(10.0 ** rng.uniform(-1.0, math.log10(w_high), count))
    return z_i, z_q, w


# max* and fold


def test_correction_shape():
    print("checking the correction table against ln(1 + exp(-d))")
    scale = 1 << numerics.METRIC_FRAC
    values = [numerics.correction(d) for d in range(numerics.MAXSTAR_END + 8)]
    assert values[0] == round(math.log(2.0) * scale)
    assert all(a >= b for a, b in zip(values, values[1:]))
    assert values[numerics.MAXSTAR_END] == 0
    for d, f in enumerate(values):
        exact = math.log1p(math.exp(-d / scale)) * scale
        assert abs(f - exact) < 2.5, d


def test_maxstar_commutative_and_shift_invariant():
    rng = np.random.default_rng(RNG_SEED)
    x = rng.integers(-(1 << 22), 1 << 22, 5000)
    y = x + rng.integers(-400, 400, 5000)
    shift = rng.integers(-(1 << 20), 1 << 20, 5000)
    for max_log in (False, True):
        a = numerics.maxstar(x, y, max_log)
        assert np.array_equal(a, numerics.maxstar(y, x, max_log))
        assert np.array_equal(a + shift, numerics.maxstar(x + shift, y + shift, max_log))
    assert numerics.maxstar(5, 5) == 5 + numerics.correction(0)
    assert numerics.maxstar(5, 5, True) == 5


def test_fold_group_order():
    print("checking the fold order on a hand-built 8-leaf group")
    leaves = [3, -40, 17, 250, -6, 90, 31, 12]
    m = numerics.maxstar
    level1 = [m(leaves[2 * j], leaves[2 * j + 1]) for j in range(4)]
    level2 = [m(level1[0], level1[1]), m(level1[2], level1[3])]
    expected = [
        (level2[0], level2[1]),
        (m(level1[0], level1[2]), m(level1[1], level1[3])),
        (
            m(m(leaves[0], leaves[2]), m(leaves[4], leaves[6])),
            m(m(leaves[1], leaves[3]), m(leaves[5], leaves[7])),
        ),
    ]
    assert numerics.fold_group(leaves) == expected
    assert numerics.root(leaves) == m(level2[0], level2[1])


def test_fold_max_log_is_class_maximum():
    rng = np.random.default_rng(RNG_SEED + 1)
    for height in range(1, 7):
        leaves = rng.integers(-(1 << 20), 1 << 20, (200, 1 << height))
        pairs = numerics.fold_groups(leaves, True)
        bits = constellations.label_bits(np.arange(1 << height), height)
        for k in range(height):
            assert np.array_equal(pairs[:, k, 0], leaves[:, bits[:, k] == 0].max(axis=1))
            assert np.array_equal(pairs[:, k, 1], leaves[:, bits[:, k] == 1].max(axis=1))


def test_fold_tracks_log_sum_exp():
    rng = np.random.default_rng(RNG_SEED + 2)
    scale = 1 << numerics.METRIC_FRAC
    leaves = rng.integers(-6 * scale, 6 * scale, (500, 64))
    pairs = numerics.fold_groups(leaves)
    bits = constellations.label_bits(np.arange(64), 6)
    for k in range(6):
        for c in (0, 1):
            exact = np.logaddexp.reduce(leaves[:, bits[:, k] == c] / scale, axis=1)
            assert np.max(np.abs(pairs[:, k, c] / scale - exact)) < 0.1


def test_fold_passes_matches_single_group():
    print("checking pass accumulation against a max-log fold of 256 leaves")
    rng = np.random.default_rng(RNG_SEED + 3)
    leaves = rng.integers(-(1 << 20), 1 << 20, (100, 256))
    groups = leaves.reshape(100, 4, 64)
    local = numerics.fold_groups(groups, True)
    roots = numerics.root_groups(groups, True)
    passes = numerics.fold_passes_array(roots, local, True)
    assert np.array_equal(passes, numerics.fold_groups(leaves, True))
    scalar = numerics.fold_passes(
        [int(r) for r in roots[0]], [[tuple(map(int, pair)) for pair in p] for p in local[0]], True
    )
    assert scalar == [tuple(map(int, pair)) for pair in passes[0]]


def test_output_code_rounding_and_saturation():
    frac = numerics.METRIC_FRAC
    lsb = 1 << (frac - 2)
    assert numerics.output_code(lsb // 2, -2, 8) == (1, False)
    assert numerics.output_code(-(lsb // 2), -2, 8) == (-1, False)
    assert numerics.output_code(lsb // 2 - 1, -2, 8) == (0, False)
    assert numerics.output_code(127 * lsb + lsb // 2 - 1, -2, 8) == (127, False)
    assert numerics.output_code(127 * lsb + lsb // 2, -2, 8) == (127, True)
    assert numerics.output_code(-(1 << 30), 1, 4) == (-7, True)


# Level constants


def test_level_constants_follow_formula():
    for order in range(2, 14, 2):
        height = order // 2
        amps, norms = fixed.level_amplitudes(height)
        c = 1.0 / math.sqrt(2.0 * ((1 << order) - 1) / 3.0)
        for i, (amp, norm) in enumerate(zip(amps, norms)):
            assert abs(amp - c * (2 * i + 1) * 2**20) <= 0.5
            assert norm == amp * amp // 2**18


# Directed cases


@pytest.mark.parametrize("shift_out", [-3, -2])
def test_16qam_example(shift_out):
    print("checking the 16-QAM example at z = 0.5 - 0.2j, w = 10")
    profile = Profile(order=4, shift_out=shift_out)
    exact, _ = double.demap_values(profile, [0.5 - 0.2j], [10.0])
    assert np.max(np.abs(exact[0] - EXAMPLE_LLRS)) < 1e-3
    z_i = measure.quantize_z([0.5])
    z_q = measure.quantize_z([-0.2])
    w = measure.quantize_w([10.0])
    assert np.max(np.abs(double.demap(profile, z_i, z_q, w)[0] - EXAMPLE_LLRS)) < 1e-3
    result = fixed.demap(profile, z_i, z_q, w)
    assert np.max(lsb_error(result, [EXAMPLE_LLRS], shift_out)) <= 1.0
    assert list(np.sign(result.code[0])) == [1, -1, -1, -1]


def test_bpsk_closed_form():
    rng = np.random.default_rng(RNG_SEED + 4)
    table = constellations.quantize_table(constellations.psk(2, 0.0))
    z_i, z_q, w = random_inputs(rng, 2000, 2.0, 4000.0)
    for shift_out in (-3, 0):
        results = [
            fixed.demap(Profile(order=1, table=True, max_log=flag, shift_out=shift_out),
                        z_i, z_q, w, table=table)
            for flag in (False, True)
        ]
        assert np.array_equal(results[0].code, results[1].code)
        closed = 4.0 * (w / 16.0) * (z_i / 4096.0)
        figures = measure.accuracy(results[0].code, results[0].saturated, closed, shift_out)
        assert figures.passes() and figures.worst <= 1.0
        assert np.max(np.abs(results[0].llr[:, 0] / 2**numerics.METRIC_FRAC - closed)) < 2**-4


def test_qpsk_closed_form():
    rng = np.random.default_rng(RNG_SEED + 5)
    z_i, z_q, w = random_inputs(rng, 2000, 2.0, 4000.0)
    closed = 2.0 * math.sqrt(2.0) * (w / 16.0)[:, None] * np.stack([z_i, z_q], 1) / 4096.0
    for table in (None, constellations.quantize_table(constellations.square_qam(2))):
        results = [
            fixed.demap(Profile(order=2, table=table is not None, max_log=flag, shift_out=-3),
                        z_i, z_q, w, table=table)
            for flag in (False, True)
        ]
        assert np.array_equal(results[0].code, results[1].code)
        figures = measure.accuracy(results[0].code, results[0].saturated, closed, -3)
        assert figures.passes() and figures.worst <= 1.0
        assert np.max(np.abs(results[0].llr / 2**numerics.METRIC_FRAC - closed)) < 2**-4
        exact = double.demap(Profile(order=2), z_i, z_q, w)
        assert np.max(np.abs(exact - closed)) < 1e-6 * np.max(np.abs(closed))


def test_zero_w_gives_zero():
    rng = np.random.default_rng(RNG_SEED + 6)
    z_i, z_q, _ = random_inputs(rng, 200, 7.9)
    w = np.zeros(200, dtype=np.int64)
    table = constellations.quantize_table(constellations.apsk256())
    for profile in (Profile(order=order) for order in range(2, 14, 2)):
        assert not np.any(fixed.demap(profile, z_i, z_q, w).code)
    for order in range(1, 9):
        profile = Profile(order=order, table=True)
        assert not np.any(fixed.demap(profile, z_i, z_q, w, table=table).code)


def test_maximum_w_far_outside():
    print("checking maximum w with z far outside the constellation")
    z_i = np.array([32767, -32768, 32767, -32768, 0])
    z_q = np.array([32767, 32767, -32768, -32768, -32768])
    w = np.full(5, (1 << 20) - 1)
    for order in range(2, 14, 2):
        profile = Profile(order=order)
        result = fixed.demap(profile, z_i, z_q, w)
        exact = double.demap(profile, z_i, z_q, w)
        figures = measure.accuracy(result.code, result.saturated, exact, profile.shift_out)
        assert figures.sign_errors == 0 and figures.beyond_two == 0
    table = constellations.quantize_table(constellations.apsk256())
    for order in (6, 8):
        profile = Profile(order=order, table=True)
        result = fixed.demap(profile, z_i, z_q, w, table=table)
        exact = double.demap(profile, z_i, z_q, w, table=table)
        figures = measure.accuracy(result.code, result.saturated, exact, profile.shift_out)
        assert figures.sign_errors == 0 and figures.beyond_two == 0


# Invariants


def test_negating_z_i_flips_only_bit_0():
    rng = np.random.default_rng(RNG_SEED + 7)
    z_i, z_q, w = random_inputs(rng, 3000, 1.6, 30000.0)
    z_i = np.maximum(z_i, -32767)
    for order in range(2, 14, 2):
        priors = rng.integers(-128, 128, (3000, order))
        priors[:, 0] = 0
        for max_log in (False, True):
            profile = Profile(order=order, iterative=True, max_log=max_log)
            base = fixed.demap(profile, z_i, z_q, w, priors)
            flipped = fixed.demap(profile, -z_i, z_q, w, priors)
            assert np.array_equal(flipped.llr[:, 0], -base.llr[:, 0])
            assert np.array_equal(flipped.code[:, 0], -base.code[:, 0])
            assert np.array_equal(flipped.llr[:, 1:], base.llr[:, 1:])


@pytest.mark.parametrize("order,table", [(4, False), (12, False), (6, True), (8, True), (7, True)])
def test_extrinsic_ignores_own_prior(order, table):
    rng = np.random.default_rng(RNG_SEED + 8 + order)
    points = constellations.quantize_table(constellations.apsk256())
    z_i, z_q, w = random_inputs(rng, 1000, 1.6, 3000.0)
    for shift_in in (-3, 0, 1):
        profile = Profile(order=order, table=table, iterative=True, extrinsic=True,
                          shift_in=shift_in)
        priors = rng.integers(-128, 128, (1000, order))
        base = fixed.demap(profile, z_i, z_q, w, priors, points)
        for k in range(order):
            changed = priors.copy()
            changed[:, k] = rng.integers(-128, 128, 1000)
            other = fixed.demap(profile, z_i, z_q, w, changed, points)
            assert np.array_equal(other.value[:, k], base.value[:, k])


@pytest.mark.parametrize("order", [4, 6])
def test_axis_path_matches_table_path(order):
    print(f"checking axis against table path for {1 << order}-QAM with priors")
    rng = np.random.default_rng(RNG_SEED + 9 + order)
    table = constellations.quantize_table(constellations.square_qam(order))
    z_i, z_q, w = random_inputs(rng, 5000, 1.4, 30000.0)
    priors = rng.integers(-128, 128, (5000, order))
    for max_log in (False, True):
        for extrinsic in (False, True):
            common = dict(order=order, iterative=True, extrinsic=extrinsic, max_log=max_log,
                          shift_in=-1, shift_out=-3)
            axis = fixed.demap(Profile(**common), z_i, z_q, w, priors)
            points = fixed.demap(Profile(table=True, **common), z_i, z_q, w, priors, table)
            assert np.max(np.abs(axis.code - points.code)) <= 1


# Fixed against double


def test_double_per_axis_matches_full_sum():
    rng = np.random.default_rng(RNG_SEED + 10)
    z_i, z_q, w = random_inputs(rng, 300, 1.4, 200.0)
    for order in (2, 4, 6, 8):
        priors = rng.integers(-128, 128, (300, order))
        profile = Profile(order=order, iterative=True, shift_in=-2)
        axis = double.demap(profile, z_i, z_q, w, priors)
        full = double.demap(profile, z_i, z_q, w, priors, per_axis=False)
        assert np.max(np.abs(axis - full)) < 1e-7


def test_double_bpsk_prior_and_extrinsic():
    table = constellations.quantize_table(constellations.psk(2, 0.0))
    profile = Profile(order=1, table=True, iterative=True, extrinsic=True)
    value = double.demap(profile, [1229], [-410], [8], [[-50]], table)
    assert abs(value[0, 0] - 4.0 * 0.5 * 1229 / 4096) < 1e-12


@pytest.mark.parametrize(
    "name,order,table",
    [
        ("qpsk", 2, False),
        ("16qam", 4, False),
        ("64qam", 6, False),
        ("256qam", 8, False),
        ("1024qam", 10, False),
        ("4096qam", 12, False),
        ("8psk", 3, True),
        ("16psk", 4, True),
        ("64apsk", 6, True),
        ("128apsk", 7, True),
        ("256apsk", 8, True),
    ],
)
def test_fixed_against_double(name, order, table):
    print(f"checking {name} against the double model with priors")
    rng = np.random.default_rng(RNG_SEED + 11 + order)
    points = None
    if table:
        points = constellations.quantize_table(constellations.named(name))
    total = None
    for es_n0_db in (0.0, 12.0, 24.0, 36.0):
        channel = measure.awgn(measure.profile_points(Profile(order=order, table=table), points),
                               1000, es_n0_db, int(rng.integers(1 << 30)))
        priors = rng.integers(-128, 128, (1000, order))
        for extrinsic in (False, True):
            profile = Profile(order=order, table=table, iterative=True, extrinsic=extrinsic,
                              shift_in=-3, shift_out=-2)
            result = fixed.demap(profile, channel.z_i, channel.z_q, channel.w, priors, points)
            exact = double.demap(profile, channel.z_i, channel.z_q, channel.w, priors, points)
            figures = measure.accuracy(result.code, result.saturated, exact, profile.shift_out)
            total = figures if total is None else total.merge(figures)
    print(f"  {total.fraction_within_one:.5f} within 1 LSB, worst {total.worst:.2f} LSB")
    assert total.passes()


# Measurement helpers


def test_gmi_limits():
    labels = np.arange(16)
    bits = constellations.label_bits(labels, 4)
    perfect = (1 - 2 * bits) * 60.0
    assert abs(measure.gmi(perfect, labels, 4) - 4.0) < 1e-9
    assert abs(measure.gmi(np.zeros((16, 4)), labels, 4)) < 1e-12


def test_awgn_is_reproducible_and_quantized():
    points = constellations.square_qam(4)
    first = measure.awgn(points, 100, 10.0, 5)
    second = measure.awgn(points, 100, 10.0, 5)
    assert np.array_equal(first.z_i, second.z_i) and np.array_equal(first.labels, second.labels)
    assert np.all(first.w == round(16 * 10.0))
    far = measure.awgn(points, 1000, -30.0, 6)
    assert far.z_i.max() == 32767 and far.z_i.min() == -32768


# Fading channel and equalizer


def binomial_margin(probability, count, sigmas=5.0):
    return sigmas * math.sqrt(probability * (1.0 - probability) / count) + 1.0 / count


def expected_z_clip_share(points, n0, steps=20000):
    """Share of equalized symbols whose z_I or z_Q leaves the port range, by integration over |h|^2."""
    # Take |h|^2 at the midpoints of its exponential distribution
    power = -np.log1p(-(np.arange(steps) + 0.5) / steps)
    sigma = np.sqrt(n0 / (2.0 * power))
    high = (measure.Z_LIMIT - 0.5) / (1 << double.Z_FRAC)
    low = -(measure.Z_LIMIT + 0.5) / (1 << double.Z_FRAC)

    def tail(distance):
        return np.array([0.5 * math.erfc(x) for x in distance / (sigma * math.sqrt(2.0))])

    share = 0.0
    for point in points:
        inside_i = 1.0 - tail(high - point.real) - tail(point.real - low)
        inside_q = 1.0 - tail(high - point.imag) - tail(point.imag - low)
        share += np.mean(1.0 - inside_i * inside_q)
    return share / len(points)


def test_fading_gain_power_and_distribution():
    print("checking mean |h|^2 and the exponential law of |h|^2 for independent gains")
    count = 200000
    power = np.abs(channel.gains(np.random.default_rng(RNG_SEED + 40), count)) ** 2
    assert abs(power.mean() - 1.0) < 5.0 / math.sqrt(count)
    for level in (0.01, 0.1, 1.0, 3.0):
        share = np.mean(power < level)
        expected = 1.0 - math.exp(-level)
        assert abs(share - expected) < binomial_margin(expected, count), (level, share, expected)


def test_slow_fading_power_and_coherence():
    coherence = 100
    print(f"checking the Gauss-Markov gain at a coherence of {coherence} symbols")
    count = 400000
    gain = channel.gains(np.random.default_rng(RNG_SEED + 41), count, coherence)
    power = np.abs(gain) ** 2

    # The power of h is correlated over about 1/(1 - rho) symbols
    rho = channel.correlation(coherence)
    spread = (1.0 + rho * rho) / (1.0 - rho * rho)
    assert abs(power.mean() - 1.0) < 4.0 * math.sqrt(spread / count), power.mean()
    assert abs(power[0] - 1.0) < 10.0

    lag = np.mean(gain[coherence:] * np.conj(gain[:-coherence])) / power.mean()
    assert abs(lag - 0.5) < 0.05, lag
    step = np.mean(gain[1:] * np.conj(gain[:-1])) / power.mean()
    assert abs(step - rho) < 0.01, step

    # Neighbouring symbols stay close, unlike independent gains
    assert np.mean(np.abs(np.diff(gain)) ** 2) < 0.05


def test_equalizer_quantization_on_chosen_points():
    print("checking z, w and the clip flags of the equalizer on chosen points")
    n0_at_top = 1.0 / 65535.9375
    # y, h, N0, z_I code, z_Q code, w code, z clipped, w clipped
    cases = [
        (0.5 - 0.25j, 1.0, 0.1, 2048, -1024, 160, False, False),
        (1.0 + 0.5j, 0.5j, 1.0, 4096, -8192, 4, False, False),
        (-1.5 + 3.0j, -2.0, 0.25, 3072, -6144, 256, False, False),
        (0.3 + 0.4j, 0.6 - 0.8j, 0.05, -573, 1966, 320, False, False),
        (0.1, 0.01, 1.0, 32767, 0, 0, True, False),
        (-0.1j, 0.01, 1.0, 0, -32768, 0, True, False),
        (7.9998 - 7.9999j, 1.0, n0_at_top, 32767, -32768, (1 << 20) - 1, False, False),
        (-8.0002 + 7.99995j, 1.0, 1.0 / 65536.0, -32768, 32767, (1 << 20) - 1, True, True),
        (1.0, 1.0, 1e-6, 4096, 0, (1 << 20) - 1, False, True),
        (3.0 - 2.0j, 0.0, 1.0, 0, 0, 0, False, False),
        (1.0, 1.0, 20.0, 4096, 0, 1, False, False),
    ]
    received, gain, n0 = (np.array(column) for column in list(zip(*cases))[:3])
    labels = np.arange(len(cases))
    for number, case in enumerate(cases):
        result = channel.equalize(labels[number : number + 1], received[number : number + 1],
                                  gain[number : number + 1], n0[number])
        got = (int(result.z_i[0]), int(result.z_q[0]), int(result.w[0]),
               bool(result.z_clipped[0]), bool(result.w_clipped[0]))
        assert got == case[3:], (number, got, case[3:])


def test_equalizer_clip_counts_match_theory():
    points = constellations.square_qam(2)
    count = 200000

    # Far z after deep fades at low Es/N0
    n0 = 1.0
    faded = channel.rayleigh(points, count, 0.0, RNG_SEED + 42)
    expected = expected_z_clip_share(points, n0)
    print(f"z clipped at 0 dB: {faded.z_clip_count} of {count}, expected share {expected:.5f}")
    assert abs(faded.z_clip_count / count - expected) < binomial_margin(expected, count)
    assert faded.w_clip_count == 0
    clipped = faded.z_clipped
    assert np.all(np.isin(faded.z_i[clipped], (-32768, 32767)) | np.isin(faded.z_q[clipped], (-32768, 32767)))

    # w above its range at high Es/N0
    n0 = 10.0 ** -4.5
    strong = channel.rayleigh(points, count, 45.0, RNG_SEED + 43)
    expected = math.exp(-(measure.W_LIMIT + 0.5) * n0 / (1 << double.W_FRAC))
    print(f"w clipped at 45 dB: {strong.w_clip_count} of {count}, expected share {expected:.5f}")
    assert abs(strong.w_clip_count / count - expected) < binomial_margin(expected, count)
    assert np.array_equal(strong.w_clipped, strong.w == measure.W_LIMIT)
    assert strong.z_clip_count == 0


def test_equalizer_w_distribution():
    count = 100000
    n0 = 0.01
    faded = channel.rayleigh(constellations.square_qam(4), count, 20.0, RNG_SEED + 44)
    print("checking the w codes at 20 dB against the exponential law of |h|^2")
    for code in (0, 16, 160, 1600, 4800):
        share = np.mean(faded.w <= code)
        expected = 1.0 - math.exp(-(code + 0.5) * n0 / (1 << double.W_FRAC))
        assert abs(share - expected) < binomial_margin(expected, count), (code, share, expected)

    # Zero w codes at 0 dB, which give all-zero LLRs
    weak = channel.rayleigh(constellations.square_qam(4), count, 0.0, RNG_SEED + 45)
    expected = 1.0 - math.exp(-0.5 / (1 << double.W_FRAC))
    share = np.mean(weak.w == 0)
    print(f"w = 0 at 0 dB: share {share:.5f}, expected {expected:.5f}")
    assert abs(share - expected) < binomial_margin(expected, count)


def test_fading_is_reproducible():
    points = constellations.square_qam(6)
    for source in (channel.rayleigh, channel.slow_rayleigh(50)):
        first = source(points, 500, 15.0, 9)
        second = source(points, 500, 15.0, 9)
        other = source(points, 500, 15.0, 10)
        for name in ("labels", "z_i", "z_q", "w", "z_clipped", "w_clipped"):
            assert np.array_equal(getattr(first, name), getattr(second, name)), name
        assert not np.array_equal(first.w, other.w)


def test_fixed_against_double_on_fading():
    print("checking 4096-QAM and 16-PSK on fading inputs against the double model with priors")
    rng = np.random.default_rng(RNG_SEED + 46)
    for name, order, table in (("4096qam", 12, False), ("16psk", 4, True)):
        points = constellations.quantize_table(constellations.named(name)) if table else None
        total = None
        for es_n0_db in (0.0, 15.0, 30.0, 45.0):
            faded = channel.rayleigh(measure.profile_points(Profile(order=order, table=table), points),
                                     1000, es_n0_db, int(rng.integers(1 << 30)))
            priors = rng.integers(-128, 128, (1000, order))
            for extrinsic in (False, True):
                profile = Profile(order=order, table=table, iterative=True, extrinsic=extrinsic,
                                  shift_in=-3, shift_out=-2)
                result = fixed.demap(profile, faded.z_i, faded.z_q, faded.w, priors, points)
                exact = double.demap(profile, faded.z_i, faded.z_q, faded.w, priors, points)
                figures = measure.accuracy(result.code, result.saturated, exact, profile.shift_out)
                total = figures if total is None else total.merge(figures)
        print(f"  {name}: {total.fraction_within_one:.5f} within 1 LSB, worst {total.worst:.2f} LSB")
        assert total.passes()


def test_constellations_have_unit_energy():
    for name in ("8psk", "16psk", "64apsk", "128apsk", "256apsk", "4096qam"):
        points = (constellations.named(name) if name != "4096qam"
                  else constellations.square_qam(12))
        assert abs(np.mean(np.abs(points) ** 2) - 1.0) < 1e-12
        codes = constellations.quantize_table(points)
        assert np.all(np.abs(codes) < 1 << 21)


# Profiles


def test_profile_encoding_and_legality():
    cfg = Cfg()
    assert reset_profile(cfg).word() == 0x6000C
    word = Profile(order=8, table=True, iterative=True, extrinsic=True, max_log=True,
                   shift_in=-3, shift_out=1).word()
    assert Profile.decode(word) == Profile(8, True, True, True, True, -3, 1)
    assert profile_word_legal(cfg, word, True)
    assert not profile_word_legal(cfg, word, False)
    for order in range(16):
        square = Profile(order=order).word()
        assert profile_word_legal(cfg, square, False) == (order in (2, 4, 6, 8, 10, 12))
        table = Profile(order=order, table=True).word()
        assert profile_word_legal(cfg, table, True) == (1 <= order <= 8)
    for shift in range(-4, 4):
        legal = -3 <= shift <= 1
        assert profile_word_legal(cfg, Profile(shift_out=shift).word(), False) == legal
        assert profile_word_legal(cfg, Profile(shift_in=shift).word(), False) == legal
    small = Cfg(lanes=1, max_qam_log2=6, table_depth=16, llr_width=4)
    assert not profile_word_legal(small, Profile(order=8).word(), False)
    assert not profile_word_legal(small, Profile(order=5, table=True).word(), True)
    assert small.config_word() == 0x84461


# Stream model


def stream_symbols(rng, count):
    return [
        (int(rng.integers(-12000, 12000)), int(rng.integers(-12000, 12000)),
         int(rng.integers(0, 1 << 12)))
        for _ in range(count)
    ]


def flow_events(result):
    return [e for e in result.events if e != "LLR_SATURATED"]


def flow_status(model):
    return model.status & ~(1 << stream.LLR_SATURATED)


def test_stream_packs_llrs_into_beats():
    print("checking LLR packing, tkeep and tlast of the stream model")
    rng = np.random.default_rng(RNG_SEED + 20)
    model = stream.StreamModel(Cfg())
    model.set_profile(3, Profile(order=12, shift_out=-1))
    symbols = stream_symbols(rng, 5)
    results = model.run(stream.symbol_beats(symbols, 4, tuser=3))
    beats = results[0].beats
    assert [b.count for b in beats] == [32, 28]
    assert [b.tlast for b in beats] == [False, True]
    assert beats[0].tkeep == 0xFFFFFFFF and beats[1].tkeep == 0x0FFFFFFF
    assert all(b.tuser == 3 for b in beats)
    values = np.array(symbols)
    direct = fixed.demap(Profile(order=12, shift_out=-1), values[:, 0], values[:, 1], values[:, 2])
    flat = beats[0].codes + beats[1].codes[:28]
    assert flat == list(direct.code.reshape(-1))
    assert beats[1].codes[28:] == [0, 0, 0, 0]
    assert model.counters == {"LLR_COUNT": 60, "SAT_COUNT": int(direct.saturated.sum()),
                              "FRAME_COUNT": 1}


def test_stream_narrow_llrs_and_tdata():
    model = stream.StreamModel(Cfg(lanes=1, max_qam_log2=6, table_depth=16, llr_width=4))
    model.set_profile(0, Profile(order=6, shift_out=1))
    symbols = [(4000, -4000, 160), (-100, 50, 32), (0, 0, 0)]
    beat = model.run(stream.symbol_beats(symbols, 1))[0].beats[0]
    assert beat.count == 18 and beat.tkeep == 0x1FF
    for i, code in enumerate(beat.codes):
        assert ((beat.tdata >> (4 * i)) & 0xF) == code & 0xF


def test_stream_empty_frames_and_lanes():
    rng = np.random.default_rng(RNG_SEED + 21)
    cfg = Cfg()
    symbols = stream_symbols(rng, 6)
    model = stream.StreamModel(cfg)
    model.set_profile(1, Profile(order=4))
    model.set_profile(2, Profile(order=2))
    reference = model.run(stream.symbol_beats(symbols, 4, tuser=1))[0]

    # Sparse lanes, an idle beat and an empty tlast beat give the same frame
    sparse = [
        stream.symbol_beat([None, None, None, None], 4, False, 1),
        stream.symbol_beat([symbols[0], None, symbols[1], None], 4, False, 2),
        stream.symbol_beat([None, None, None, None], 4, False, 2),
        stream.symbol_beat([symbols[2], symbols[3], symbols[4], symbols[5]], 4, False, 2),
        stream.symbol_beat([None] * 4, 4, True, 2),
    ]
    partial = stream.symbol_beat([symbols[0]], 4, False, 1)
    partial.tkeep = 0x7F
    again = model.run(sparse + [partial, stream.SymbolBeat(0, 0, True, 2)])
    assert again[0].beats == reference.beats
    assert again[1].beats == [] and again[1].events == ["EMPTY_FRAME"]
    assert flow_status(model) == 1 << stream.EMPTY_FRAME
    assert model.counters["FRAME_COUNT"] == 2


def test_stream_prior_frames():
    print("checking prior frame ends: normal, empty tlast, long and short")
    rng = np.random.default_rng(RNG_SEED + 22)
    cfg = Cfg()
    profile = Profile(order=8, iterative=True, extrinsic=True, shift_in=-1)
    symbols = stream_symbols(rng, 5)
    codes = rng.integers(-128, 128, 40)
    values = np.array(symbols)
    expected = fixed.demap(profile, values[:, 0], values[:, 1], values[:, 2],
                           codes.reshape(5, 8)).code

    def run(prior_stream, frames=1):
        model = stream.StreamModel(cfg)
        model.set_profile(0, profile)
        beats = stream.symbol_beats(symbols, 4) * frames
        return model, model.run(beats, prior_stream)

    normal = stream.prior_beats(codes)
    model, results = run(normal)
    assert np.array_equal(results[0].codes, expected) and flow_status(model) == 0

    # The last prior's beat without tlast, then an empty tlast beat
    split = stream.prior_beats(codes)
    split[-1].tlast = False
    model, results = run(split + [stream.PriorBeat(0, 0, False), stream.PriorBeat(0, 0, True)])
    assert np.array_equal(results[0].codes, expected) and flow_status(model) == 0

    # Extra priors in the last beat, then the next frame still lines up
    long_stream = stream.prior_beats(list(codes) + [5, 6, 7])
    model, results = run(long_stream + normal, 2)
    assert flow_events(results[0]) == ["PRIOR_LONG"]
    assert np.array_equal(results[1].codes, expected) and flow_events(results[1]) == []

    # Extra beats after the last prior's beat are discarded through tlast
    extra = stream.prior_beats(codes)
    extra[-1].tlast = False
    model, results = run(extra + stream.prior_beats([1] * 40) + normal, 2)
    assert flow_events(results[0]) == ["PRIOR_LONG"]
    assert np.array_equal(results[0].codes, expected)
    assert np.array_equal(results[1].codes, expected)

    # A short prior frame reads the missing priors as zero
    model, results = run(stream.prior_beats(codes[:33]))
    padded = np.concatenate([codes[:33], np.zeros(7, dtype=np.int64)]).reshape(5, 8)
    short = fixed.demap(profile, values[:, 0], values[:, 1], values[:, 2], padded).code
    assert flow_events(results[0]) == ["PRIOR_SHORT"]
    assert np.array_equal(results[0].codes, short)

    # An empty iterative frame takes one prior frame
    model = stream.StreamModel(cfg)
    model.set_profile(0, profile)
    results = model.run([stream.SymbolBeat(0, 0, True, 0)] + stream.symbol_beats(symbols, 4),
                        [stream.PriorBeat(0, 0, True)] + normal)
    assert flow_events(results[0]) == ["EMPTY_FRAME"]
    assert np.array_equal(results[1].codes, expected)


def test_stream_tables_and_counters():
    rng = np.random.default_rng(RNG_SEED + 23)
    cfg = Cfg()
    model = stream.StreamModel(cfg)
    table = Profile(order=8, table=True).word()
    assert not model.write_profile(4, table)
    assert model.read_profile(4) == reset_profile(cfg).word()
    points = constellations.quantize_table(constellations.apsk256())
    model.load_bank(1, points)
    model.swap()
    assert model.write_profile(4, table)
    symbols = stream_symbols(rng, 3)
    result = model.run(stream.symbol_beats(symbols, 4, tuser=4))[0]
    values = np.array(symbols)
    direct = fixed.demap(Profile(order=8, table=True), values[:, 0], values[:, 1], values[:, 2],
                         table=points)
    assert np.array_equal(result.codes, direct.code)
    model.counters["LLR_COUNT"] = stream.COUNTER_MAX - 3
    model.run(stream.symbol_beats(symbols, 4, tuser=4))
    assert model.counters["LLR_COUNT"] == stream.COUNTER_MAX


# Register map


def test_register_access_rules():
    cfg = Cfg()
    assert regs.reset_value(regs.ID) == 0x494F4C01
    assert regs.reset_value(regs.CONFIG) == cfg.config_word()
    assert regs.reset_value(regs.profile_address(7)) == 0x6000C
    assert regs.read_error(0x002) and regs.read_error(0x030) and regs.read_error(0x060)
    assert not regs.read_error(regs.table_address(1, 255, True))
    small = Cfg(table_depth=16)
    assert regs.read_error(regs.table_address(0, 16), small)
    assert not regs.write_error(regs.STATUS, 0x1F)
    assert regs.write_error(regs.ID, 0) and regs.write_error(regs.BANK, 0)
    assert regs.write_error(regs.LLR_COUNT, 0, strb=0x7)
    idle = regs.BankState()
    assert regs.write_error(regs.table_address(0, 3), 5, bank=idle)
    assert not regs.write_error(regs.table_address(1, 3, True), 5, bank=idle)
    assert regs.write_error(regs.table_address(1, 3), 5, bank=regs.BankState(pending=True))
    assert regs.write_error(regs.table_address(1, 3), 5, bank=regs.BankState(busy=(False, True)))
    assert regs.write_error(regs.SWAP, 1, bank=regs.BankState(pending=True))
    assert not regs.write_error(regs.SWAP, 0, bank=regs.BankState(pending=True))
    table = Profile(order=6, table=True).word()
    assert regs.write_error(regs.profile_address(0), table, bank=idle)
    assert not regs.write_error(regs.profile_address(0), table, bank=regs.BankState(1, valid=True))
    assert regs.table_readback(0xFFE00000 | 0x200000) == 0xFFE00000
    assert regs.table_readback(0x3FFFFF) == 0xFFFFFFFF
    assert regs.table_readback(0x1FFFFF) == 0x1FFFFF
