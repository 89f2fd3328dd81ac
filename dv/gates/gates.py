# Gate-level runs of the smallest build in Icarus

import os
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner as cocotb_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import sim  # noqa: E402

sim.setup_path()
sys.path.insert(0, str(Path(__file__).resolve().parent))

from tb import builds  # noqa: E402

BUILD = "l1-q6-t16-w4"
TOPLEVEL = builds.toplevel(BUILD)
WORK = sim.REPO / "build" / "gates"
RTL_VIEW = WORK / "rtl" / f"{TOPLEVEL}.v"
NETLIST = WORK / "syn" / "results" / "asap7" / TOPLEVEL / "base" / "1_2_yosys.v"
TESTS = ["reset_from_x", "example_16qam", "random_frames"]
SEED = 12


def cell_models():
    """The platform's RVT cell models and its empty physical cells."""
    flow_home = os.environ.get("FLOW_HOME", "")
    assert flow_home, "FLOW_HOME is not set, so the ASAP7 cell models cannot be found"
    folder = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(model) for model in models if not model.is_file()]
    assert len(models) > 1 and not missing, f"ASAP7 cell models missing in {folder}: {missing or 'no RVT files'}"
    return models


def check_results(results):
    """Every gate-level test ran and passed."""
    assert results.is_file(), f"no results file at {results}"
    cases = {case.get("name"): case for case in ElementTree.parse(results).iter("testcase")}
    for name in TESTS:
        assert name in cases, f"{name} did not run, results hold {sorted(cases)}"
        case = cases[name]
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        verdict = "FAIL" if failed else "SKIP" if skipped else "PASS"
        print(f"gates: {name} {verdict}, {float(case.get('time', 0)):.0f} s", flush=True)
        assert not failed and not skipped, f"{name} did not pass"


def run(view, sources):
    for source in sources:
        assert Path(source).is_file(), f"{view}: {source} does not exist"
    build_dir = WORK / f"icarus-{view}"
    test_dir = WORK / f"run-{view}"
    runner = cocotb_runner.get_runner("icarus")
    print(f"gates: iverilog {TOPLEVEL} ({view}, build {BUILD}), {len(sources)} files", flush=True)
    start = time.monotonic()
    build_dir.mkdir(parents=True, exist_ok=True)
    log_file = build_dir / "build.log"
    try:
        runner.build(
            sources=sources,
            hdl_toplevel=TOPLEVEL,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            always=True,
            log_file=log_file,
        )
    except RuntimeError as error:
        tail = log_file.read_text(errors="replace").splitlines()[-20:] if log_file.exists() else []
        raise RuntimeError(f"{view}: iverilog failed:\n" + "\n".join(tail)) from error
    print(f"gates: compiled in {time.monotonic() - start:.0f} s, log in {log_file}", flush=True)

    start = time.monotonic()
    print(f"gates: vvp, tests {', '.join(TESTS)}, seed {SEED}", flush=True)
    results = runner.test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module="gates_top",
        seed=SEED,
        extra_env={"IOL_SEED": str(SEED), "IOL_BUILD": BUILD},
        build_dir=build_dir,
        test_dir=test_dir,
    )
    print(f"gates: simulated in {time.monotonic() - start:.0f} s", flush=True)
    check_results(Path(results))


def test_rtl():
    run("rtl", [RTL_VIEW])


def test_netlist():
    run("netlist", [NETLIST] + cell_models())
