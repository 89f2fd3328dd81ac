"""Fold unit tests under pytest"""

import fcntl
import hashlib
import os
import sys
from pathlib import Path

import pytest

import cocotb_tools.runner as cocotb_runner

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TOP = "iol_fold_wrap"
RTL_FILES = ["iol_pkg.sv", "iol_maxstar.sv", "iol_fold.sv"]

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "--no-timing",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O3",
]

# Line, branch and cover-property coverage when IOL_COVERAGE is set. The runner
# verilates on every call, and --skip-identical keeps an unchanged build as it is.
COVERAGE = os.environ.get("IOL_COVERAGE", "") not in ("", "0")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--skip-identical"] if COVERAGE else []

# Each test case with its fixed seed
CASES = {
    "heights": 11,
    "breakpoints": 12,
    "extremes": 13,
    "random_single": 14,
    "multi_pass": 15,
    "mixed": 16,
    "reset_in_traffic": 17,
}


class FoldVerilator(cocotb_runner.Verilator):
    """Verilator runner that exposes only the wrapper ports.

    The stock runner marks every signal public, which makes the fold's
    C++ about four times larger and its build several minutes long.
    """

    def _build_command(self):
        verilate, make = super()._build_command()
        verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
        return [verilate, make + ["OPT_FAST=-O1", "OPT_SLOW=-O0"]]


def rtl_dir():
    return (REPO / os.environ.get("IOL_RTL_DIR", "rtl")).resolve()


def build_dir():
    # A mutant copy of the RTL gets its own build folder
    base = rtl_dir()
    if base == (REPO / "rtl").resolve():
        key = "rtl"
    else:
        key = "rtl-" + hashlib.sha1(str(base).encode()).hexdigest()[:10]
    return REPO / "build" / ("coverage/fold" if COVERAGE else "fold") / key


@pytest.fixture(scope="module")
def runner():
    for entry in (str(REPO / "dv" / "model"), str(HERE)):
        if entry not in sys.path:
            sys.path.insert(0, entry)
    sources = [rtl_dir() / name for name in RTL_FILES] + [HERE / "iol_fold_wrap.sv"]
    control = HERE / "iol_fold_wrap.vlt"
    missing = [str(path) for path in sources + [control] if not path.is_file()]
    assert not missing, f"missing sources: {missing}"
    jobs = int(os.environ.get("IOL_BUILD_JOBS", "2"))
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    simulator = FoldVerilator()
    print(f"build: verilator {TOP} from {rtl_dir()} into {build_dir()}", flush=True)

    # Parallel workers share the build, so they take turns
    build_dir().mkdir(parents=True, exist_ok=True)
    with open(build_dir().parent / f"{build_dir().name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        simulator.build(
            sources=[cocotb_runner.VerilatorControlFile(control)] + sources,
            hdl_toplevel=TOP,
            build_args=BUILD_ARGS + COVERAGE_ARGS + ["--build-jobs", str(jobs)],
            build_dir=build_dir(),
            log_file=build_dir() / "build.log",
        )
    return simulator


@pytest.mark.parametrize("case", list(CASES))
def test_fold(runner, case):
    seed = CASES[case]
    print(f"run: cocotb_fold.{case} seed {seed}", flush=True)
    runner.test(
        hdl_toplevel=TOP,
        test_module="cocotb_fold",
        test_filter=rf"\.{case}$",
        seed=seed,
        plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
        extra_env={"IOL_SEED": str(seed)},
        build_dir=build_dir(),
        test_dir=build_dir() / "runs" / case,
    )
