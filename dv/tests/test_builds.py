# Top-level tests at the smallest build, a mixed build and the default

import pytest
from build_cases import CI_CASES, DEFAULT_EXTRA, params

from tb import sim

# Together with the default these reach both ends of every build range
CI_BUILDS = ["l1-q6-t16-w4", "l3-q10-t64-w5"]

CASES = params(["default"], DEFAULT_EXTRA) + params(CI_BUILDS, CI_CASES)


@pytest.mark.parametrize("build, module, name, seed", CASES)
def test_build(build, module, name, seed):
    sim.run_top(sim.build_top(build), module, name, seed)
