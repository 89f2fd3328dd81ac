"""Quasi-cyclic LDPC code, layered decoder and interleaver"""

from dataclasses import dataclass

import numpy as np

LIFTING = 96
BASE_COLUMNS = 24
CODE_SEED = 0x1DC0
NORMALIZATION = 0.75
UNUSED = -1

# Information column degrees by rate, cycled over the columns
RATES = {"1/2": (0.5, (8, 3, 3)), "3/4": (0.75, (6, 3, 3))}


@dataclass(frozen=True)
class QcCode:
    """A code given by its base matrix of cyclic shifts (UNUSED for a zero block).

    Block column c, shift s, block row r: check t of row r sees bit
    c * lifting + (t + s) mod lifting. The last parity_blocks columns form a
    staircase of identity blocks, so the parity bits follow from the
    information bits by running sums.
    """

    base: np.ndarray
    lifting: int

    @property
    def rows(self):
        return self.base.shape[0]

    @property
    def columns(self):
        return self.base.shape[1]

    @property
    def info_blocks(self):
        return self.columns - self.rows

    @property
    def length(self):
        return self.columns * self.lifting

    @property
    def info_length(self):
        return self.info_blocks * self.lifting

    @property
    def rate(self):
        return self.info_blocks / self.columns

    def layer_indices(self, row):
        """Bit indices (degree, lifting) of the checks of one block row."""
        checks = np.arange(self.lifting)
        return np.array(
            [
                column * self.lifting + (checks + shift) % self.lifting
                for column, shift in enumerate(self.base[row])
                if shift != UNUSED
            ]
        )

    def parity_matrix(self):
        """Full parity-check matrix (rows * lifting, length) of 0/1."""
        matrix = np.zeros((self.rows * self.lifting, self.length), dtype=np.uint8)
        for row in range(self.rows):
            indices = self.layer_indices(row)
            checks = row * self.lifting + np.arange(self.lifting)
            for bits in indices:
                matrix[checks, bits] = 1
        return matrix

    def syndrome(self, codewords):
        """Check sums (batch, rows * lifting) of 0/1 codewords (batch, length)."""
        codewords = np.atleast_2d(codewords)
        sums = [
            np.bitwise_xor.reduce(codewords[:, self.layer_indices(row)], axis=1)
            for row in range(self.rows)
        ]
        return np.concatenate(sums, axis=1)

    def encode(self, info):
        """Codewords (batch, length) of information bits (batch, info_length)."""
        info = np.atleast_2d(np.asarray(info, dtype=np.uint8))
        size = self.lifting
        blocks = info.reshape(info.shape[0], self.info_blocks, size)
        parity = np.zeros((info.shape[0], self.rows, size), dtype=np.uint8)
        running = np.zeros((info.shape[0], size), dtype=np.uint8)

        # Accumulate each block row's information sum down the staircase
        for row in range(self.rows):
            for column in range(self.info_blocks):
                shift = self.base[row, column]
                if shift != UNUSED:
                    running ^= np.roll(blocks[:, column], -shift, axis=1)
            parity[:, row] = running
        return np.concatenate([info, parity.reshape(info.shape[0], -1)], axis=1)


def _has_short_cycle(base, row_pairs, column, size):
    # A 4-cycle closes when two columns see the same shift difference on two rows
    for first, second in row_pairs:
        difference = (base[first, column] - base[second, column]) % size
        for other in range(base.shape[1]):
            if other == column or base[first, other] == UNUSED or base[second, other] == UNUSED:
                continue
            if (base[first, other] - base[second, other]) % size == difference:
                return True
    return False


def build_code(rate, lifting=LIFTING, columns=BASE_COLUMNS, degree=3, seed=CODE_SEED, attempts=200):
    """A code of the given rate, built from a seed and free of 4-cycles.

    Information columns get `degree` blocks each, placed on the lightest rows,
    with random shifts drawn until no 4-cycle remains.
    """
    rng = np.random.default_rng(seed)
    rows = round(columns * (1.0 - rate))
    info_blocks = columns - rows
    base = np.full((rows, columns), UNUSED, dtype=np.int64)

    # Place the identity staircase of the parity part
    for step in range(rows):
        base[step, info_blocks + step] = 0
        if step + 1 < rows:
            base[step + 1, info_blocks + step] = 0

    # Place the information columns
    degrees = np.resize(np.atleast_1d(degree), info_blocks)
    for column, count in enumerate(degrees):
        weights = np.count_nonzero(base != UNUSED, axis=1) + rng.random(rows)
        chosen = np.sort(np.argsort(weights)[:count])
        pairs = [(a, b) for i, a in enumerate(chosen) for b in chosen[i + 1 :]]
        for _ in range(attempts):
            base[chosen, column] = rng.integers(0, lifting, count)
            if not _has_short_cycle(base, pairs, column, lifting):
                break
        else:
            raise RuntimeError(f"no 4-cycle-free shifts for column {column} after {attempts} draws")
    return QcCode(base, lifting)


def named_code(name):
    """The rate 1/2 or 3/4 code of the testbench."""
    rate, degrees = RATES[name]
    return build_code(rate, degree=degrees)


@dataclass
class Decoded:
    """Posterior and extrinsic LLRs (batch, length), positive favouring 0."""

    posterior: np.ndarray
    extrinsic: np.ndarray

    @property
    def hard(self):
        return (self.posterior < 0).astype(np.uint8)


class LayeredDecoder:
    """Layered normalized min-sum decoding, one layer per block row."""

    def __init__(self, code, iterations=20, normalization=NORMALIZATION):
        self.code = code
        self.iterations = iterations
        self.normalization = normalization
        self.layers = [code.layer_indices(row) for row in range(code.rows)]

    def decode(self, channel):
        """Run the fixed number of iterations on channel LLRs (batch, length)."""
        channel = np.atleast_2d(np.asarray(channel, dtype=np.float64))
        batch = channel.shape[0]
        posterior = channel.copy()
        messages = [np.zeros((batch,) + indices.shape) for indices in self.layers]

        for _ in range(self.iterations):
            for layer, indices in enumerate(self.layers):
                # Take the layer's old messages out of the posterior
                incoming = posterior[:, indices] - messages[layer]
                magnitude = np.abs(incoming)
                signs = np.where(incoming < 0, -1.0, 1.0)

                # Find the two smallest magnitudes of each check
                smallest = np.argmin(magnitude, axis=1)
                first = np.take_along_axis(magnitude, smallest[:, None, :], axis=1)
                np.put_along_axis(magnitude, smallest[:, None, :], np.inf, axis=1)
                second = np.min(magnitude, axis=1, keepdims=True)
                own = np.arange(indices.shape[0])[None, :, None] == smallest[:, None, :]

                # Send each bit the scaled minimum over the other bits
                parity = np.prod(signs, axis=1, keepdims=True)
                update = self.normalization * parity * signs * np.where(own, second, first)
                posterior[:, indices] = incoming + update
                messages[layer] = update
        return Decoded(posterior, posterior - channel)


class Interleaver:
    """Random bit interleaver: demapper position j carries code bit order[j]."""

    def __init__(self, length, seed):
        self.order = np.random.default_rng(seed).permutation(length)

    def to_demapper(self, values):
        return np.asarray(values)[..., self.order]

    def to_decoder(self, values):
        values = np.asarray(values)
        out = np.empty_like(values)
        out[..., self.order] = values
        return out
