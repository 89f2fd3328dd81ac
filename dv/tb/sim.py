# Shared Verilator builds of iol_top

import fcntl
import hashlib
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb_tools.runner as cocotb_runner

REPO = Path(__file__).resolve().parents[2]
TB = Path(__file__).resolve().parent
TOP = "iol_top"
DEFAULT_BUILD = "default"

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

# Line, branch and cover-property coverage when IOL_COVERAGE is set. The runner
# verilates on every call, and --skip-identical keeps an unchanged build as it is.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--skip-identical"]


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


def build_dir(build=DEFAULT_BUILD):
    # Keep one build per RTL folder so that mutant copies never reuse the
    # objects of the shipped RTL.
    base = rtl_dir()
    if base == (REPO / "rtl").resolve():
        key = "rtl"
    else:
        key = "rtl-" + hashlib.sha1(str(base).encode()).hexdigest()[:10]
    folder = "top" if build == DEFAULT_BUILD else f"top-{build}"
    if coverage():
        folder += "-coverage"
    return REPO / "build" / folder / key


def run_root(build=DEFAULT_BUILD):
    if build == DEFAULT_BUILD:
        return REPO / "build" / ("coverage/top" if coverage() else "tests")
    return REPO / "build" / "builds" / ("coverage" if coverage() else "tests") / build


def python_path():
    return [str(REPO / "dv" / "model"), str(REPO / "dv"), str(REPO / "dv" / "tests")]


def setup_path():
    for entry in reversed(python_path()):
        if entry not in sys.path:
            sys.path.insert(0, entry)


@dataclass
class Build:
    """A finished Verilator build and the name of its configuration."""

    name: str
    toplevel: str
    directory: Path
    runner: object


_BUILT = {}


def build_top(build=DEFAULT_BUILD):
    """Build iol_top, or the wrapper at a named build, once per process."""
    setup_path()
    from tb import builds

    builds.cfg_of(build)
    key = (build, str(build_dir(build)))
    if key in _BUILT:
        if isinstance(_BUILT[key], Exception):
            raise RuntimeError(f"Verilator build of {build} failed earlier in this run") from _BUILT[key]
        return _BUILT[key]
    jobs = int(os.environ.get("IOL_BUILD_JOBS", "2"))
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner = cocotb_runner.get_runner("verilator")
    toplevel = builds.toplevel(build)
    directory = build_dir(build)
    print(f"build: verilator {toplevel}, build {build}, from {rtl_dir()} into {directory}", flush=True)
    log_file = directory / "build.log"
    directory.mkdir(parents=True, exist_ok=True)
    sources = [TB / "public.vlt"] + rtl_sources()
    if build != DEFAULT_BUILD:
        sources = [TB / "public_build.vlt"] + rtl_sources() + [TB / "iol_top_build.sv"]
    sources += [REPO / entry for entry in (REPO / "dv" / "formal" / "sva.f").read_text().split()]
    # Two pytest runs on one tree share the build, so they take turns
    lock = open(directory.parent / f"{directory.name}.lock", "w")
    fcntl.flock(lock, fcntl.LOCK_EX)
    try:
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            parameters=builds.parameters(build),
            build_args=BUILD_ARGS + (COVERAGE_ARGS if coverage() else []) + ["--build-jobs", str(jobs)],
            build_dir=directory,
            log_file=log_file,
        )
    except RuntimeError as error:
        tail = log_file.read_text(errors="replace").splitlines()[-30:] if log_file.exists() else []
        failure = RuntimeError(f"Verilator build of {toplevel} ({build}) failed:\n" + "\n".join(tail))
        _BUILT[key] = failure
        raise failure from error
    finally:
        fcntl.flock(lock, fcntl.LOCK_UN)
        lock.close()
    print(f"build: done, log in {log_file}", flush=True)
    result = Build(build, toplevel, directory, runner)
    _BUILT[key] = result
    return result


def run_top(build, module, testcase, seed, extra_env=None, name=None):
    # Every run gets its own folder so that results and logs never collide.
    name = name or f"{module}.{testcase}"
    test_dir = run_root(build.name) / name
    env = {"IOL_SEED": str(seed), "IOL_BUILD": build.name}
    env.update(extra_env or {})
    print(f"run: {module}.{testcase} seed {seed}, build {build.name}", flush=True)
    build.runner.test(
        hdl_toplevel=build.toplevel,
        hdl_toplevel_lang="verilog",
        test_module=module,
        test_filter=rf"\.{testcase}$",
        seed=seed,
        plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
        extra_env=env,
        build_dir=build.directory,
        test_dir=test_dir,
    )


def build_all(names):
    """Build several configurations at once, for a parallel test run that follows."""
    from concurrent.futures import ProcessPoolExecutor

    with ProcessPoolExecutor(max_workers=len(names)) as pool:
        failures = []
        for name, future in [(name, pool.submit(_build_one, name)) for name in names]:
            error = future.result()
            if error:
                failures.append(f"{name}: {error}")
    return failures


def _build_one(name):
    try:
        build_top(name)
    except RuntimeError as error:
        return str(error)
    return None


if __name__ == "__main__":
    import time

    # Build the named configurations, or those of the top-level suite
    setup_path()
    from test_builds import CI_BUILDS

    names = sys.argv[1:] or [DEFAULT_BUILD] + CI_BUILDS
    started = time.monotonic()
    problems = build_all(names)
    for problem in problems:
        print(f"build: FAIL, {problem}", file=sys.stderr)
    print(f"build: {len(names)} builds took {time.monotonic() - started:.0f} s", flush=True)
    sys.exit(1 if problems else 0)
