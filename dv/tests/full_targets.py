# Full accuracy, GMI and loop measurements, run apart from CI

import pytest

from tb import sim

ACCURACY_CASES = [
    "accuracy_qpsk",
    "accuracy_16qam",
    "accuracy_64qam",
    "accuracy_256qam",
    "accuracy_1024qam",
    "accuracy_4096qam",
    "accuracy_8psk",
    "accuracy_16psk",
    "accuracy_64apsk",
    "accuracy_fading_qpsk",
    "accuracy_fading_16qam",
    "accuracy_fading_64qam",
    "accuracy_fading_256qam",
    "accuracy_fading_1024qam",
    "accuracy_fading_4096qam",
    "accuracy_fading_8psk",
    "accuracy_fading_16psk",
    "accuracy_fading_64apsk",
]


LOOP_CASES = ["loop_gray_16qam", "loop_sp_8psk"]


@pytest.fixture(scope="session")
def runner():
    return sim.build_top()


@pytest.mark.parametrize("name", ACCURACY_CASES)
def test_full_targets(runner, name):
    sim.run_top(
        runner,
        "top_accuracy",
        name,
        seed=7,
        extra_env={"IOL_TARGETS": "full"},
        name=f"full.{name}",
    )


@pytest.mark.parametrize("name", LOOP_CASES)
def test_full_loop(runner, name):
    sim.run_top(
        runner,
        "top_loop",
        name,
        seed=7,
        extra_env={"IOL_TARGETS": "full"},
        name=f"full.{name}",
    )
