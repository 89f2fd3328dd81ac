#!/usr/bin/env python3
"""One-line RTL mutants."""

import argparse
import csv
import hashlib
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path("dv/mutants/table.csv")
WORK = Path("build/mutants")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status", "disposition"]
KEY_COLUMNS = ["id", "unit", "file", "class", "operator", "old", "new", "test", "disposition"]
DEFAULT_SEED = "iola-sdm"
MAX_WAIVED = 2
ROW_TIMEOUT = 1800
BASELINE_TIMEOUT = 3600

CONTROL_WORDS = re.compile(
    r"valid|ready|last|first|state|count|credit|seq|pass|busy|pending|swap|bank|"
    r"full|empty|enable|psel|penable|pwrite|pslverr|irq|status|error|ptr|head|tail|"
    r"flush|bind|stall|hold|keep|tuser|push|pop|wr_|rd_|start|done|accept",
    re.IGNORECASE,
)
DECLARATION = re.compile(
    r"^(module|endmodule|package|endpackage|import|parameter|localparam|typedef|input|output|"
    r"inout|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|`include|"
    r"`define|`timescale)\b"
)
SKIPPED = re.compile(r"^for \(|rst_n|\$(display|error|fatal|info|warning|finish|stop)|\b(assert|assume|cover)\b")
TYPED_DECLARATION = re.compile(r"^(\w+::)?\w+_t\b(?!')")
ELABORATION_TASK = re.compile(r"^\$(error|fatal|warning|info)\b")
GENERATE_LABEL = re.compile(r"\bbegin\s*:\s*g_\w+")
LVALUE = re.compile(r"^\s*[\w.\[\]:{}, ']+$")


def code_part(line):
    """Return the line without a trailing comment."""
    index = line.find("//")
    return line if index < 0 else line[:index]


# Fault operators
def swap_tokens(line, pairs):
    code = code_part(line)
    results = []
    for old, new in pairs:
        for match in re.finditer(re.escape(old), code):
            results.append(line[: match.start()] + new + line[match.end():])
    return results


def op_add_sub(line):
    return swap_tokens(line, [(" + ", " - "), (" - ", " + ")])


def op_relational(line):
    code = code_part(line)
    results = swap_tokens(line, [(" < ", " <= "), (" > ", " >= "), (" >= ", " > ")])
    for match in re.finditer(" <= ", code):
        if LVALUE.match(code[: match.start()]):
            continue
        results.append(line[: match.start()] + " < " + line[match.end():])
    return results


def op_logical(line):
    return swap_tokens(line, [(" && ", " || "), (" || ", " && ")])


def op_equality(line):
    return swap_tokens(line, [(" == ", " != "), (" != ", " == ")])


def op_bitwise(line):
    return swap_tokens(line, [(" & ", " | "), (" | ", " & ")])


def op_invert_condition(line):
    code = code_part(line)
    results = []
    for match in re.finditer(r"\bif \(", code):
        start = match.end()
        depth = 1
        for position in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            if depth == 0:
                condition = line[start:position]
                results.append(line[:start] + "!(" + condition + ")" + line[position:])
                break
    return results


def op_drop_negation(line):
    code = code_part(line)
    return [line[: m.start()] + line[m.end():] for m in re.finditer(r"[~!](?!=)", code)]


def op_constant(line):
    code = code_part(line)
    results = []
    for match in re.finditer(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b", code):
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = int(digits, radix)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        results.append(line[: match.start()] + f"{width}'{base}{text}" + line[match.end():])
    for match in re.finditer(r"(?<![\w'.\[:])(\d+)(?![\w'.:\]])", code):
        value = int(match.group(1)) + 1
        results.append(line[: match.start()] + str(value) + line[match.end():])
    return results


def op_bit_index(line):
    code = code_part(line)
    results = []
    for match in re.finditer(r"(?<=\w)\[(\d+)\]", code):
        index = int(match.group(1))
        shifted = index - 1 if index > 0 else index + 1
        results.append(line[: match.start()] + f"[{shifted}]" + line[match.end():])
    return results


OPERATORS = {
    "add-sub": op_add_sub,
    "relational": op_relational,
    "logical": op_logical,
    "equality": op_equality,
    "bitwise": op_bitwise,
    "invert-condition": op_invert_condition,
    "drop-negation": op_drop_negation,
    "constant": op_constant,
    "bit-index": op_bit_index,
}


def mutations(line):
    """Return (operator, new line) for every fault the operators allow."""
    found = []
    for name, operator in OPERATORS.items():
        for new in operator(line):
            if new != line:
                found.append((name, new))
    return found


def eligible_lines(path):
    """Yield (line number, text) of lines that can carry a fault."""
    lines = path.read_text().splitlines()
    depth = 0
    skip_depth = None
    in_declaration = False
    in_parameters = False
    for number, line in enumerate(lines, start=1):
        text = line.strip()
        code = code_part(text).strip()
        if re.match(r"`(ifdef|ifndef)\b", text):
            depth += 1
            if skip_depth is None and text.startswith("`ifndef SYNTHESIS"):
                skip_depth = depth
            continue
        if text.startswith("`else") and skip_depth == depth:
            skip_depth = None
            continue
        if text.startswith("`endif"):
            if skip_depth == depth:
                skip_depth = None
            depth -= 1
            continue
        if skip_depth is not None or not text or text.startswith("//"):
            continue

        # Skip declarations to their semicolon and parameter overrides of instances
        if in_declaration:
            in_declaration = not code.endswith(";")
            continue
        if in_parameters:
            in_parameters = not code.startswith(")")
            continue
        if code.endswith("#("):
            in_parameters = True
            continue
        if DECLARATION.match(text) or TYPED_DECLARATION.match(text):
            in_declaration = not code.endswith(";")
            continue

        # Skip build checks, which only stop elaboration
        following = next((later.strip() for later in lines[number:] if later.strip()), "")
        if re.match(r"(end )?(else )?if\b", code) and ELABORATION_TASK.match(following):
            continue
        if SKIPPED.search(text):
            continue
        if mutations(text):
            yield number, text


def classify(text):
    """Call a line control if it steers flow, is boolean or names a handshake, counter or state.

    A generate condition only selects structure, so its words alone decide.
    """
    code = code_part(text)
    if CONTROL_WORDS.search(code):
        return "control"
    if GENERATE_LABEL.search(code):
        return "datapath"
    if re.match(r"(end )?(else )?(if|case|unique case|priority case)\b", code):
        return "control"
    if re.search(r"&&|\|\||=\s+1'b[01];", code):
        return "control"
    return "datapath"


def digest(*parts):
    return int(hashlib.sha256("|".join(parts).encode()).hexdigest(), 16)


# Table access
def read_table(text=None):
    if text is None:
        if not TABLE.exists():
            return []
        text = TABLE.read_text()
    rows = list(csv.DictReader(io.StringIO(text)))
    for row in rows:
        if list(row.keys()) != COLUMNS:
            sys.exit(f"mutants: {TABLE} does not have the columns {','.join(COLUMNS)}")
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def committed_rows():
    result = subprocess.run(
        ["git", "show", f"HEAD:{TABLE.as_posix()}"], capture_output=True, text=True, check=False
    )
    if result.returncode != 0:
        return None
    return {row["id"]: row for row in read_table(result.stdout)}


# Drawing
def random_source(seed, path):
    """Write a byte stream for shuf that depends on the seed only."""
    with open(path, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(items, seed):
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random-source.bin"
    random_source(seed, source)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def draw(args):
    rows = read_table()
    files = [Path(name) for name in args.files] if args.files else [Path(f"rtl/iol_{args.unit}.sv")]
    control = (args.count + 1) // 2 if args.control is None else args.control
    wanted = {"control": control, "datapath": args.count - control}
    # Never draw a line again, including that of a row pruned since the last commit
    committed = committed_rows() or {}
    taken = {(row["file"], row["old"]) for row in rows + list(committed.values())}

    # Collect candidate lines per class
    candidates = {"control": [], "datapath": []}
    texts = {}
    for path in files:
        if not path.exists():
            sys.exit(f"mutants: {path} does not exist")
        for number, text in eligible_lines(path):
            if (path.as_posix(), text) in taken:
                continue
            key = f"{path.as_posix()}:{number}"
            texts[key] = text
            candidates[classify(text)].append(key)
    print(f"mutants: {args.unit}: {len(candidates['control'])} control and "
          f"{len(candidates['datapath'])} datapath lines eligible")

    # Draw lines with shuf and pick one fault each
    # Never reuse the id of a row that was pruned after the last commit
    known = [row["id"] for row in rows] + list(committed)
    next_id = 1 + max((int(name[1:]) for name in known), default=0)
    added = []
    for kind in ("control", "datapath"):
        if wanted[kind] > len(candidates[kind]):
            sys.exit(f"mutants: {args.unit} has {len(candidates[kind])} {kind} lines, "
                     f"{wanted[kind]} wanted")
        if wanted[kind] == 0:
            continue
        drawn = shuffle(candidates[kind], f"{args.seed}:{args.unit}:{kind}")[: wanted[kind]]
        for key in drawn:
            file_name, number = key.rsplit(":", 1)
            text = texts[key]
            choices = mutations(text)
            operator, new = choices[digest(args.seed, key, text) % len(choices)]
            added.append({
                "id": f"M{next_id:03d}",
                "unit": args.unit,
                "file": file_name,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": text,
                "new": new,
                "test": args.test,
                "status": "",
                "disposition": "",
            })
            next_id += 1

    write_table(rows + added)
    for row in added:
        print(f"mutants: added {row['id']} {row['file']}:{row['line']} {row['class']} {row['operator']}")
        print(f"    - {row['old']}\n    + {row['new']}")
    print(f"mutants: {len(added)} rows added to {TABLE}, commit the table before running them")


# Running
def locate(lines, row):
    """Return the index of the row's line, or None if it is gone."""
    recorded = int(row["line"]) - 1
    if 0 <= recorded < len(lines) and lines[recorded].strip() == row["old"]:
        return recorded
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - recorded))


def apply(row, folder):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    line = lines[index]
    indent = line[: len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return index + 1


def copy_tree(destination):
    """Copy the RTL and the testbench, so every run has its own builds and results."""
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, destination / folder, ignore=ignore)


def module_name(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    if match is None:
        sys.exit(f"mutants: FAIL, no module in {path}")
    return match.group(1)


def builds(folder, top):
    """Elaborate the module of the mutated file alone, so other units cannot fail it."""
    commands = [
        ["slang", "--top", top, "-q", "-f", "rtl/iol.f"],
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", top, "-f", "rtl/iol.f"],
    ]
    log = ""
    for command in commands:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True, check=False)
        log += " ".join(command) + "\n" + result.stdout + result.stderr
        if result.returncode != 0:
            return False, log
    return True, log


def simulator_failed(folder, log):
    """True if a Verilator or C++ build inside the test failed."""
    if re.search(r"Verilator build of .* failed", log):
        return True
    for path in (folder / "build").rglob("build.log"):
        text = path.read_text(errors="replace")
        if "Exiting due to" in text or "make: ***" in text:
            return True
    return False


def test_results(report):
    """Return {node name: passed} from a JUnit report."""
    if not report.exists():
        return {}
    results = {}
    for case in ElementTree.parse(report).getroot().iter("testcase"):
        failed = any(child.tag in ("failure", "error", "skipped") for child in case)
        results[case.get("name")] = not failed
    return results


def pytest_command(tests, report):
    # Ignore xfail marks, so a failing test is never read as a pass
    return [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "--runxfail",
            f"--junitxml={report.resolve()}", *tests]


def run_pytest(tests, folder, timeout, report):
    """Run pytest nodes in an RTL and testbench copy, return (exit code or None on time-out, seconds, log)."""
    env = {name: value for name, value in os.environ.items() if name not in ("IOL_RTL_DIR", "IOL_COVERAGE")}
    env.setdefault("IOL_BUILD_JOBS", "2")
    start = time.monotonic()

    # Run in a new session so that a time-out also stops the simulator
    process = subprocess.Popen(
        pytest_command(tests, report), cwd=folder, env=env,
        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, start_new_session=True,
    )
    try:
        log, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        return None, time.monotonic() - start, log
    return process.returncode, time.monotonic() - start, log


def test_name(test):
    return test.split("::")[-1]


def build_group(test):
    """Tests that share one simulator build, so the baseline builds each once."""
    if test.startswith("dv/fold/"):
        return "fold"
    match = re.search(r"test_build\[([\w-]+):", test)
    return match.group(1) if match else "default"


def build_size(test):
    """Rough size of the build a test runs on, to start the longest builds first."""
    group = build_group(test)
    if group == "fold":
        return 0
    match = re.fullmatch(r"l(\d+)-q(\d+)-t\d+-w\d+", group)
    return int(match.group(1)) << int(match.group(2)) if match else 4 << 12


def say(text):
    """Print one line in a single write, so that lines of parallel threads never mix."""
    sys.stdout.write(text + "\n")
    sys.stdout.flush()


def run_baseline(name, tests, folder):
    """Run one build's catching tests on the unchanged copy, return a failure or None."""
    say(f"mutants: baseline {name}: {' '.join(test_name(t) for t in tests)}")
    report = WORK / f"baseline-{name}.xml"
    report.unlink(missing_ok=True)
    code, seconds, log = run_pytest(tests, folder, BASELINE_TIMEOUT, report)
    (WORK / f"baseline-{name}.log").write_text(log)
    results = test_results(report)
    missing = [t for t in tests if not results.get(test_name(t), False)]
    if code != 0 or missing:
        say(log[-4000:])
        return f"{name} ({'time-out' if code is None else f'exit {code}'}, not passed: {' '.join(missing) or 'none'})"
    say(f"mutants: baseline {name} passed in {seconds:.0f} s")
    return None


def run_row(row, top, limit, keep):
    """Apply one row to its own copy and run its test, return (outcome, seconds, log)."""
    folder = WORK / row["id"]
    copy_tree(folder)
    line = apply(row, folder) if top else None
    seconds = 0.0
    if line is None:
        outcome, log = "gone", f"line not found: {row['old']}\n"
    else:
        row["line"] = str(line)
        ok, log = builds(folder, top)
        if not ok:
            outcome = "build-error"
        else:
            report = folder / "result.xml"
            code, seconds, log = run_pytest([row["test"]], folder, limit, report)
            passed = test_results(report).get(test_name(row["test"]))
            if code is None:
                outcome = "timeout"
            elif code == 0 and passed:
                outcome = "survived"
            elif code == 1 and simulator_failed(folder, log):
                outcome = "build-error"
            elif code == 1 and passed is False:
                outcome = "killed"
            else:
                outcome = "test-error"
    if not keep:
        shutil.rmtree(folder, ignore_errors=True)
    return outcome, seconds, log


def run(args):
    started = time.monotonic()
    rows = read_table()
    selected = [
        row for row in rows
        if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)
    ]
    if not selected:
        sys.exit(f"mutants: FAIL, no rows in {TABLE} for the selection")

    # Refuse rows that are not committed as they stand
    committed = committed_rows()
    if committed is None:
        sys.exit(f"mutants: FAIL, {TABLE} is not committed")
    changed = [
        row["id"] for row in selected
        if row["id"] not in committed or any(row[c] != committed[row["id"]][c] for c in KEY_COLUMNS)
    ]
    if changed:
        sys.exit(f"mutants: FAIL, rows {' '.join(changed)} differ from the committed table, commit it first")

    # Check that the unchanged units build
    WORK.mkdir(parents=True, exist_ok=True)
    tops = {row["file"]: module_name(Path(row["file"])) for row in selected if Path(row["file"]).exists()}
    for file_name, top in sorted(tops.items()):
        ok, log = builds(Path("."), top)
        if not ok:
            print(log[-4000:])
            sys.exit(f"mutants: FAIL, {top} in {file_name} does not build unchanged")

    # Group the catching tests by the build they share for the unchanged copy
    groups = {}
    for test in sorted({row["test"] for row in selected}):
        groups.setdefault(build_group(test), []).append(test)
    baseline_folder = WORK / "baseline"
    copy_tree(baseline_folder)

    # Run the unchanged copy beside the rows, largest builds first. A row's
    # outcome counts only if every catching test passes on the unchanged copy.
    order = sorted(selected, key=lambda row: -build_size(row["test"]))
    baseline_order = sorted(groups, key=lambda name: -build_size(groups[name][0]))
    print(f"mutants: running {len(order)} rows and {len(groups)} baseline builds, {args.jobs} at a time", flush=True)
    counts = {}
    baseline_failures = []
    done = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_baseline, name, groups[name], baseline_folder): None for name in baseline_order}
        futures.update({
            pool.submit(run_row, row, tops.get(row["file"]), args.timeout, args.keep): row for row in order
        })
        for future in as_completed(futures):
            row = futures[future]
            if row is None:
                failure = future.result()
                if failure:
                    baseline_failures.append(failure)
                continue
            outcome, seconds, log = future.result()
            row["status"] = outcome
            counts[outcome] = counts.get(outcome, 0) + 1
            (WORK / f"{row['id']}.log").write_text(log)
            done += 1
            say(f"mutants: [{done}/{len(order)}] {row['id']} {row['unit']} {row['file']}:{row['line']} "
                f"{row['operator']} -> {outcome} ({seconds:.0f} s)")
    shutil.rmtree(baseline_folder, ignore_errors=True)
    if baseline_failures:
        sys.exit("mutants: FAIL, catching tests do not pass on the unchanged RTL, so no outcome counts: "
                 + "; ".join(baseline_failures))
    write_table(rows)

    # Summarize and judge
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    print(f"mutants: run took {time.monotonic() - started:.0f} s")
    waived = [row["id"] for row in rows if row["disposition"].startswith("waived")]
    failures = []
    for row in selected:
        accepted = row["status"] == "killed" or (
            row["status"] == "survived" and row["disposition"].startswith(("waived", "equivalent"))
        )
        if not accepted:
            failures.append(f"{row['id']} {row['status']}")
    if len(waived) > MAX_WAIVED:
        failures.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    if failures:
        print("mutants: FAIL, " + "; ".join(failures))
        print("mutants: a survivor needs a new test or an equivalence proof, "
              "a build-error or gone row is removed with the prune command")
        return 1
    print("mutants: PASS")
    return 0


def prune(_args):
    rows = read_table()
    kept = [row for row in rows if row["status"] not in ("build-error", "gone")]
    for row in rows:
        if row not in kept:
            print(f"mutants: removed {row['id']} ({row['status']}) {row['file']}: {row['old']}")
    write_table(kept)
    print(f"mutants: {len(rows) - len(kept)} rows removed, {len(kept)} kept")


def main():
    os.chdir(ROOT)
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants.")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append rows for one unit to the table")
    draw_parser.add_argument("unit", help="unit name, for example fold")
    draw_parser.add_argument("--test", required=True, help="pytest node id that catches the rows")
    draw_parser.add_argument("--count", type=int, required=True, help="rows to add")
    draw_parser.add_argument("--control", type=int, help="rows in control logic (default half, rounded up)")
    draw_parser.add_argument("--files", nargs="+", help="unit files (default rtl/iol_<unit>.sv)")
    draw_parser.add_argument("--seed", default=DEFAULT_SEED, help="seed of the shuf random source")

    run_parser = commands.add_parser("run", help="run rows against their tests")
    run_parser.add_argument("--units", nargs="+", help="units to run (default all)")
    run_parser.add_argument("--ids", nargs="+", help="row ids to run")
    run_parser.add_argument("--timeout", type=float, default=ROW_TIMEOUT,
                            help=f"seconds per row, build included (default {ROW_TIMEOUT})")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                            help="rows built and run at once (default half the cores)")
    run_parser.add_argument("--keep", action="store_true", help="keep the RTL copies")

    commands.add_parser("prune", help="remove rows that did not build or whose line is gone")

    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
    elif args.command == "run":
        sys.exit(run(args))
    else:
        prune(args)


if __name__ == "__main__":
    main()
