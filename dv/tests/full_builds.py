# Every build-aware top-level test over the build ranges, run apart from CI

import pytest
from build_cases import ALL_CASES, params

from tb import sim

FULL_BUILDS = [
    "l1-q6-t16-w4",
    "l3-q10-t64-w5",
    "l2-q8-t128-w6",
    "l4-q6-t32-w7",
    "l1-q12-t256-w8",
]


@pytest.mark.parametrize("build, module, name, seed", params(FULL_BUILDS, ALL_CASES))
def test_full_build(build, module, name, seed):
    sim.run_top(sim.build_top(build), module, name, seed)
