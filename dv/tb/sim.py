# Shared Verilator build of iol_top

import fcntl
import hashlib
import os
import sys
from pathlib import Path

import cocotb_tools.runner as cocotb_runner

REPO = Path(__file__).resolve().parents[2]
TOP = "iol_top"

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "--no-timing",
    "--no-public-flat-rw",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O3",
]

# Line, branch and cover-property coverage when IOL_COVERAGE is set
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def coverage():
    return os.environ.get("IOL_COVERAGE", "") not in ("", "0")


def rtl_dir():
    return (REPO / os.environ.get("IOL_RTL_DIR", "rtl")).resolve()


def file_list():
    local = rtl_dir() / "iol.f"
    return local if local.is_file() else REPO / "rtl" / "iol.f"


def rtl_sources():
    base = rtl_dir()
    sources = []
    for line in file_list().read_text().splitlines():
        entry = line.strip()
        if not entry or entry.startswith(("#", "//")):
            continue
        if entry.startswith("rtl/"):
            sources.append(base / entry[len("rtl/"):])
        else:
            sources.append(REPO / entry)
    return sources


def build_dir():
    # Keep one build per RTL folder so that mutant copies never reuse the
    # objects of the shipped RTL.
    base = rtl_dir()
    if base == (REPO / "rtl").resolve():
        key = "rtl"
    else:
        key = "rtl-" + hashlib.sha1(str(base).encode()).hexdigest()[:10]
    return REPO / "build" / ("top-coverage" if coverage() else "top") / key


def run_root():
    return REPO / "build" / ("coverage/top" if coverage() else "tests")


def python_path():
    return [str(REPO / "dv" / "model"), str(REPO / "dv"), str(REPO / "dv" / "tests")]


def setup_path():
    for entry in reversed(python_path()):
        if entry not in sys.path:
            sys.path.insert(0, entry)


def build_top():
    setup_path()
    jobs = int(os.environ.get("IOL_BUILD_JOBS", "2"))
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner = cocotb_runner.get_runner("verilator")
    print(f"build: verilator {TOP} from {rtl_dir()} into {build_dir()}", flush=True)
    log_file = build_dir() / "build.log"
    build_dir().mkdir(parents=True, exist_ok=True)
    # Two pytest runs on one tree share the build, so they take turns
    lock = open(build_dir().parent / f"{build_dir().name}.lock", "w")
    fcntl.flock(lock, fcntl.LOCK_EX)
    try:
        runner.build(
            sources=[Path(__file__).with_name("public.vlt")] + rtl_sources(),
            hdl_toplevel=TOP,
            build_args=BUILD_ARGS + (COVERAGE_ARGS if coverage() else []) + ["--build-jobs", str(jobs)],
            build_dir=build_dir(),
            log_file=log_file,
        )
    except RuntimeError as error:
        tail = log_file.read_text(errors="replace").splitlines()[-30:] if log_file.exists() else []
        raise RuntimeError("Verilator build of iol_top failed:\n" + "\n".join(tail)) from error
    finally:
        fcntl.flock(lock, fcntl.LOCK_UN)
        lock.close()
    print(f"build: done, log in {log_file}", flush=True)
    return runner


def run_top(runner, module, testcase, seed, extra_env=None, name=None):
    # Every run gets its own folder so that results and logs never collide.
    name = name or f"{module}.{testcase}"
    test_dir = run_root() / name
    env = {"IOL_SEED": str(seed)}
    env.update(extra_env or {})
    print(f"run: {module}.{testcase} seed {seed}", flush=True)
    runner.test(
        hdl_toplevel=TOP,
        hdl_toplevel_lang="verilog",
        test_module=module,
        test_filter=rf"\.{testcase}$",
        seed=seed,
        plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
        extra_env=env,
        build_dir=build_dir(),
        test_dir=test_dir,
    )
