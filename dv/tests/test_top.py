# Top-level tests of iol_top, one simulation per case on the shared build

import pytest

from tb import sim


def case(module, name, seed, xfail=None):
    marks = [pytest.mark.xfail(reason=xfail, strict=False)] if xfail else []
    return pytest.param(module, name, seed, id=f"{module}.{name}", marks=marks)


CASES = [
    # Registers
    case("top_regs", "reset_values", 1),
    case("top_regs", "profile_values", 2),
    case("top_regs", "profile_values_after_swap", 3),
    case("top_regs", "access_errors", 4),
    case("top_regs", "table_access", 5),
    # Square path, directed
    case("top_directed", "example_16qam", 11),
    case("top_directed", "qpsk_closed_form", 12),
    case("top_directed", "zero_reliability", 13),
    case("top_directed", "maximum_reliability", 14),
    case("top_directed", "negate_in_phase", 15),
    # Square path, random
    case("top_square", "square_qpsk", 21),
    case("top_square", "square_16qam", 22),
    case("top_square", "square_64qam", 23),
    case("top_square", "square_256qam", 24),
    case("top_square", "square_1024qam", 25),
    case("top_square", "square_4096qam", 26),
    # Framing
    case("top_frames", "mode_changes_back_to_back", 31),
    case("top_frames", "empty_last_beats", 32),
    case("top_frames", "empty_tail_sequence", 33),
    case("top_frames", "empty_frames", 34),
    case("top_frames", "profile_write_races", 35),
    # Reset
    case("top_reset", "reset_mid_traffic", 41),
    case("top_reset", "reset_with_priors", 42),
    # Rate and latency
    case("top_perf", "square_rates", 51),
    case("top_perf", "square_rates_with_priors", 52),
    case("top_perf", "table_rates", 53),
    case("top_perf", "single_pass_latency", 54),
    # Accuracy and GMI, reduced (full_targets.py runs the full set)
    case("top_accuracy", "accuracy_qpsk", 61),
    case("top_accuracy", "accuracy_16qam", 62),
    case("top_accuracy", "accuracy_64qam", 63),
    case("top_accuracy", "accuracy_256qam", 64),
    case("top_accuracy", "accuracy_1024qam", 65),
    case("top_accuracy", "accuracy_4096qam", 66),
    case("top_accuracy", "accuracy_8psk", 67),
    case("top_accuracy", "accuracy_16psk", 68),
    case("top_accuracy", "accuracy_64apsk", 69),
    # Table constellations
    case("top_table", "table_8psk", 71),
    case("top_table", "table_16psk", 72),
    case("top_table", "table_64apsk", 73),
    case("top_table", "table_128apsk", 74),
    case("top_table", "table_256apsk", 75),
    case("top_table", "bpsk_closed_form", 76),
    case("top_table", "psk_boundaries_high_w", 77),
    case("top_table", "axis_matches_table", 78),
    case("top_table", "multipass_backpressure", 79),
    case("top_table", "mode_switching", 80),
    # Priors and extrinsic output
    case("top_priors", "priors_order_2", 81),
    case("top_priors", "priors_order_4", 82),
    case("top_priors", "priors_order_6", 83),
    case("top_priors", "priors_order_8", 84),
    case("top_priors", "priors_order_10", 85),
    case("top_priors", "priors_order_12", 86),
    case("top_priors", "extrinsic_ignores_own_prior", 87),
    case("top_priors", "opposing_saturated_priors", 88),
    case("top_priors", "zero_reliability_with_priors", 89),
    case("top_priors", "prior_frame_shapes", 90),
    case("top_priors", "empty_iterative_frames", 91),
    # Banks
    case("top_banks", "swap_races", 101),
    case("top_banks", "match_swap", 102),
    case("top_banks", "table_refused_after_reset", 103),
    # Counters, status and interrupt
    case("top_counters", "status_and_irq", 111),
    case("top_counters", "counters_clear_and_count", 112),
    case("top_counters", "counters_saturate", 113),
    # Corners for the cover points
    case("top_cover_corners", "output_stall_holds_every_credit", 121),
    case("top_cover_corners", "status_clear_races_events", 122),
    case("top_cover_corners", "swap_request_at_frame_start", 123),
    case("top_cover_corners", "late_prior_tails", 124),
    # Rare cases, many times each under backpressure
    case("top_rare", "fifo_two_beat_push", 161),
    case("top_rare", "match_swap_rounds", 162),
    case("top_rare", "table_refused_busy_bank", 163),
    case("top_rare", "counter_clear_races_count", 164),
    # Rayleigh fading, w per symbol across its range
    case("top_fading", "fading_mixed_orders", 141),
    # Iterative loop with the LDPC decoder model
    case("top_loop", "loop_gray_16qam", 131),
    case("top_loop", "loop_sp_8psk", 132),
    case("top_loop", "loop_priors_first", 133),
]


@pytest.fixture(scope="session")
def runner():
    return sim.build_top()


@pytest.mark.parametrize("module, name, seed", CASES)
def test_top(runner, module, name, seed):
    sim.run_top(runner, module, name, seed)
