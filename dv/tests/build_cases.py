# Top-level cases that each build offers

import re
import zlib

import pytest

from tb import builds

SQUARE_NAMES = {"qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8, "1024qam": 10, "4096qam": 12}
TABLE_NAMES = {"8psk": 3, "16psk": 4, "64apsk": 6, "128apsk": 7, "256apsk": 8}

# Every build-aware case, in the order of the default suite
ALL_CASES = [
    ("top_regs", "reset_values"),
    ("top_regs", "profile_values"),
    ("top_regs", "profile_values_after_swap"),
    ("top_regs", "access_errors"),
    ("top_regs", "table_access"),
    ("top_directed", "example_16qam"),
    ("top_directed", "qpsk_closed_form"),
    ("top_directed", "zero_reliability"),
    ("top_directed", "maximum_reliability"),
    ("top_directed", "negate_in_phase"),
    *[("top_square", f"square_{name}") for name in SQUARE_NAMES],
    ("top_frames", "mode_changes_back_to_back"),
    ("top_frames", "empty_last_beats"),
    ("top_frames", "empty_tail_sequence"),
    ("top_frames", "empty_frames"),
    ("top_frames", "profile_write_races"),
    ("top_reset", "reset_mid_traffic"),
    ("top_reset", "reset_with_priors"),
    ("top_perf", "square_rates"),
    ("top_perf", "square_rates_with_priors"),
    ("top_perf", "table_rates"),
    ("top_perf", "single_pass_latency"),
    *[("top_accuracy", f"accuracy_{name}") for name in SQUARE_NAMES],
    *[("top_accuracy", f"accuracy_{name}") for name in ("8psk", "16psk", "64apsk")],
    *[("top_table", f"table_{name}") for name in TABLE_NAMES],
    ("top_table", "bpsk_closed_form"),
    ("top_table", "psk_boundaries_high_w"),
    ("top_table", "axis_matches_table"),
    ("top_table", "multipass_backpressure"),
    ("top_table", "mode_switching"),
    *[("top_priors", f"priors_order_{order}") for order in SQUARE_NAMES.values()],
    ("top_priors", "extrinsic_ignores_own_prior"),
    ("top_priors", "opposing_saturated_priors"),
    ("top_priors", "zero_reliability_with_priors"),
    ("top_priors", "prior_frame_shapes"),
    ("top_priors", "empty_iterative_frames"),
    ("top_banks", "swap_races"),
    ("top_banks", "match_swap"),
    ("top_banks", "table_refused_after_reset"),
    ("top_counters", "status_and_irq"),
    ("top_counters", "counters_clear_and_count"),
    ("top_formats", "format_options"),
    ("top_formats", "prior_scaling"),
    ("top_formats", "partial_beats"),
    ("top_builds", "every_mode"),
]

# The CI share of a non-default build: every mode with priors and
# backpressure, the formats, empty tlast beats, a reset, the register
# checks that depend on the build, rates and latency.
CI_CASES = [
    ("top_regs", "reset_values"),
    ("top_regs", "profile_values"),
    ("top_regs", "table_access"),
    ("top_builds", "every_mode"),
    ("top_formats", "format_options"),
    ("top_formats", "prior_scaling"),
    ("top_formats", "partial_beats"),
    ("top_frames", "empty_last_beats"),
    ("top_priors", "prior_frame_shapes"),
    ("top_table", "mode_switching"),
    ("top_reset", "reset_mid_traffic"),
    ("top_perf", "square_rates"),
    ("top_perf", "table_rates"),
    ("top_perf", "single_pass_latency"),
]

# Cases that the default suite in test_top.py lacks
DEFAULT_EXTRA = [
    ("top_formats", "format_options"),
    ("top_formats", "prior_scaling"),
    ("top_formats", "partial_beats"),
    ("top_builds", "every_mode"),
]


def offered(cfg, module, name):
    """False for a case that needs a mode, table or LLR width the build lacks."""
    match = re.fullmatch(r"(?:square|accuracy)_(\w+)", name)
    if match and match.group(1) in SQUARE_NAMES:
        if SQUARE_NAMES[match.group(1)] > cfg.max_qam_log2:
            return False
    elif match and match.group(1) in TABLE_NAMES:
        if TABLE_NAMES[match.group(1)] > cfg.table_log2:
            return False
    match = re.fullmatch(r"table_(\w+)", name)
    if match and match.group(1) in TABLE_NAMES and TABLE_NAMES[match.group(1)] > cfg.table_log2:
        return False
    match = re.fullmatch(r"priors_order_(\d+)", name)
    if match and int(match.group(1)) > cfg.max_qam_log2:
        return False
    if module == "top_accuracy" and cfg.llr_width != 8:
        return False
    if name == "multipass_backpressure" and cfg.table_depth < 128:
        return False
    return True


def seed_of(build, module, name):
    """A fixed seed per build and case."""
    return zlib.crc32(f"{build}:{module}.{name}".encode()) % 100_000


def params(build_names, chosen):
    """pytest parameters (build, module, name, seed) of the chosen cases that each build offers."""
    result = []
    for build in build_names:
        cfg = builds.cfg_of(build)
        for module, name in chosen:
            if offered(cfg, module, name):
                seed = seed_of(build, module, name)
                result.append(pytest.param(build, module, name, seed, id=f"{build}:{module}.{name}"))
    return result
