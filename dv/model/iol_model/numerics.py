"""max* and fold arithmetic of the bit-exact model"""

from dataclasses import dataclass

import numpy as np

METRIC_FRAC = 5

MAXSTAR_END = 123
MAXSTAR_BREAK = (0, 9, 15, 21, 27, 47, 78, 94)
MAXSTAR_VALUE = (22, 18, 15, 13, 11, 6, 2, 1)
MAXSTAR_SHIFT_A = (1, 1, 2, 2, 2, 3, 0, 0)
MAXSTAR_SHIFT_B = (0, 0, 0, 0, 0, 0, 0, 0)


@dataclass(frozen=True)
class MaxStarTable:
    """Segments of the max* correction in metric LSBs."""

    end: int
    breaks: tuple
    values: tuple
    shift_a: tuple
    shift_b: tuple

    def __post_init__(self):
        if self.breaks[0] != 0:
            raise ValueError("the first segment must start at 0")
        if list(self.breaks) != sorted(self.breaks):
            raise ValueError("breakpoints must increase")
        if self.breaks[-1] >= self.end:
            raise ValueError("the last segment must start below the end")
        # Tabulate f once for every d below the end, f(end) = 0
        lut = np.zeros(self.end + 1, dtype=np.int64)
        for d in range(self.end):
            lut[d] = self.segment_value(d)
        object.__setattr__(self, "lut", lut)

    def segment_value(self, d):
        if d >= self.end:
            return 0
        s = max(i for i, b in enumerate(self.breaks) if b <= d)
        t = d - self.breaks[s]
        f = self.values[s]
        if self.shift_a[s]:
            f -= t >> self.shift_a[s]
        if self.shift_b[s]:
            f -= t >> self.shift_b[s]
        return max(0, f)


DEFAULT_TABLE = MaxStarTable(
    MAXSTAR_END, MAXSTAR_BREAK, MAXSTAR_VALUE, MAXSTAR_SHIFT_A, MAXSTAR_SHIFT_B
)


def correction(d, table=None):
    """Correction f(d) for d = |x - y| >= 0, scalar or array."""
    table = table or DEFAULT_TABLE
    if np.ndim(d) == 0:
        d = int(d)
        if d < 0:
            raise ValueError("d must not be negative")
        return int(table.lut[min(d, table.end)])
    d = np.asarray(d, dtype=np.int64)
    return table.lut[np.minimum(d, table.end)]


def maxstar(x, y, max_log=False, table=None):
    """max(x, y) + f(|x - y|), or max(x, y) when max_log is set.

    Scalars give a Python int. Arrays broadcast, and max_log may be an array
    (one flag per symbol, broadcast against x and y).
    """
    if np.ndim(x) == 0 and np.ndim(y) == 0 and np.ndim(max_log) == 0:
        x = int(x)
        y = int(y)
        top = max(x, y)
        if max_log:
            return top
        return top + correction(abs(x - y), table)
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    top = np.maximum(x, y)
    f = correction(np.abs(x - y), table)
    return top + np.where(np.asarray(max_log, dtype=bool), 0, f)


def _pair_fold(values, max_log, table):
    # Fold adjacent pairs until one value is left
    while values.shape[-1] > 1:
        values = maxstar(values[..., 0::2], values[..., 1::2], max_log, table)
    return values[..., 0]


def fold_groups(leaves, max_log=False, table=None):
    """Vectorized fold: leaves (..., 2^B) gives int64 array (..., B, 2) of (A0, A1).

    max_log is a bool or an array of the leading shape.
    """
    leaves = np.asarray(leaves, dtype=np.int64)
    size = leaves.shape[-1]
    height = size.bit_length() - 1
    if size < 2 or size != 1 << height:
        raise ValueError("a group holds a power of two leaves, at least 2")
    flag = np.asarray(max_log, dtype=bool)[..., None]

    # Build the shared tree, levels[h] holds N(h, j)
    levels = [leaves]
    for _ in range(height):
        below = levels[-1]
        levels.append(maxstar(below[..., 0::2], below[..., 1::2], flag, table))

    # Fold each bit's even and odd subtrees
    out = np.empty(leaves.shape[:-1] + (height, 2), dtype=np.int64)
    for k in range(height):
        subtrees = levels[height - 1 - k]
        for c in (0, 1):
            out[..., k, c] = _pair_fold(subtrees[..., c::2], flag, table)
    return out


def root_groups(leaves, max_log=False, table=None):
    """Vectorized N(B, 0) of groups (..., 2^B)."""
    leaves = np.asarray(leaves, dtype=np.int64)
    flag = np.asarray(max_log, dtype=bool)[..., None]
    return _pair_fold(leaves, flag, table)


def fold_group(leaves, max_log=False, table=None):
    """(A0, A1) per bit of one group of 2^B leaves, bit 0 (label MSB) first."""
    pairs = fold_groups(np.asarray(leaves, dtype=np.int64), bool(max_log), table)
    return [(int(a0), int(a1)) for a0, a1 in pairs]


def root(leaves, max_log=False, table=None):
    """N(B, 0) of one group."""
    return int(root_groups(np.asarray(leaves, dtype=np.int64), bool(max_log), table))


def fold_passes_array(roots, local_pairs, max_log=False, table=None):
    """Vectorized pass accumulation.

    roots (..., P) and local_pairs (..., P, 6, 2) give (..., log2 P + 6, 2),
    pass bits first, then the local bits.
    """
    roots = np.asarray(roots, dtype=np.int64)
    local_pairs = np.asarray(local_pairs, dtype=np.int64)
    passes = roots.shape[-1]
    pass_bits = passes.bit_length() - 1
    if passes < 2 or passes != 1 << pass_bits:
        raise ValueError("passes must be a power of two, at least 2")
    flag = np.asarray(max_log, dtype=bool)[..., None]
    local = local_pairs.shape[-2]
    out = np.empty(roots.shape[:-1] + (pass_bits + local, 2), dtype=np.int64)

    # Fold the pass roots by pass label bit
    for i in range(pass_bits):
        for c in (0, 1):
            members = [p for p in range(passes) if (p >> (pass_bits - 1 - i)) & 1 == c]
            out[..., i, c] = _pair_fold(roots[..., members], flag, table)

    # Fold the local classes across passes
    for k in range(local):
        for c in (0, 1):
            out[..., pass_bits + k, c] = _pair_fold(local_pairs[..., :, k, c], flag, table)
    return out


def fold_passes(roots, local_pairs, max_log=False, table=None):
    """(A0, A1) of a multi-pass symbol in output order, pass bits first."""
    pairs = fold_passes_array(roots, local_pairs, bool(max_log), table)
    return [(int(a0), int(a1)) for a0, a1 in pairs]


def output_codes(value, shift_out, llr_width, frac=None):
    """Vectorized output code: returns (code, saturated) arrays."""
    frac = METRIC_FRAC if frac is None else frac
    value = np.asarray(value, dtype=np.int64)
    shift = frac + np.asarray(shift_out, dtype=np.int64)
    if np.any(shift < 1):
        raise ValueError("F + s_out must be at least 1")
    limit = (1 << (llr_width - 1)) - 1
    magnitude = (np.abs(value) + (np.int64(1) << (shift - 1))) >> shift
    saturated = magnitude > limit
    code = np.sign(value) * np.minimum(magnitude, limit)
    return code.astype(np.int64), saturated


def output_code(value, shift_out, llr_width, frac=None):
    """Output code of one value with F fraction bits: (code, saturated)."""
    code, saturated = output_codes(int(value), int(shift_out), llr_width, frac)
    return int(code), bool(saturated)
