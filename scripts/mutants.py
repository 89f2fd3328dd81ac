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
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path("dv/mutants/table.csv")
WORK = Path("build/mutants")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status", "disposition"]
KEY_COLUMNS = ["id", "unit", "file", "class", "operator", "old", "new", "test", "disposition"]
DEFAULT_SEED = "iola-sdm"
MAX_WAIVED = 2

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
    taken = {(row["file"], row["old"]) for row in rows}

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
    known = [row["id"] for row in rows] + list(committed_rows() or {})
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


def copy_rtl(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    shutil.copytree("rtl", destination / "rtl")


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


def remove_builds(folder):
    """Delete the simulator builds of an RTL copy."""
    # The testbench keys each Verilator build folder by a hash of the RTL folder.
    key = "rtl-" + hashlib.sha1(str((folder / "rtl").resolve()).encode()).hexdigest()[:10]
    for path in list(Path("build").glob(f"**/{key}")) + list(Path("build").glob(f"**/{key}.lock")):
        if path.is_dir():
            shutil.rmtree(path, ignore_errors=True)
        else:
            path.unlink(missing_ok=True)


def run_test(test, folder, timeout):
    """Run one pytest node on the RTL copy in folder and return (outcome, seconds, log)."""
    env = dict(os.environ)
    env["IOL_RTL_DIR"] = str((folder / "rtl").resolve())
    env.setdefault("IOL_BUILD_JOBS", "2")
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", test]
    start = time.monotonic()

    # Run in a new session so that a time-out also stops the simulator
    process = subprocess.Popen(
        command, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, start_new_session=True
    )
    try:
        log, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        return "timeout", time.monotonic() - start, log
    seconds = time.monotonic() - start
    if process.returncode == 0:
        return "survived", seconds, log
    if process.returncode == 1:
        # A simulator that does not build fails the test without judging the mutant.
        if "Exiting due to" in log or "make: ***" in log:
            return "build-error", seconds, log
        return "killed", seconds, log
    return "test-error", seconds, log


def run(args):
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

    # Check that the unchanged RTL builds and passes every catching test
    folder = WORK / "baseline"
    copy_rtl(folder)
    tops = {row["file"]: module_name(Path(row["file"])) for row in selected if Path(row["file"]).exists()}
    for file_name, top in sorted(tops.items()):
        ok, log = builds(folder, top)
        if not ok:
            print(log[-4000:])
            sys.exit(f"mutants: FAIL, {top} in {file_name} does not build unchanged")
    limits = {}
    for test in sorted({row["test"] for row in selected}):
        print(f"mutants: baseline {test}", flush=True)
        outcome, seconds, log = run_test(test, folder, 3600)
        if outcome != "survived":
            print(log[-4000:])
            sys.exit(f"mutants: FAIL, {test} does not pass on the unchanged RTL ({outcome})")
        limits[test] = args.timeout or max(120.0, 4 * seconds + 60)
        print(f"mutants: baseline passed in {seconds:.0f} s, time-out {limits[test]:.0f} s", flush=True)
    if not args.keep:
        remove_builds(folder)
        shutil.rmtree(folder)

    # Apply each row to its own copy and run its test
    for number, row in enumerate(selected, start=1):
        folder = WORK / row["id"]
        copy_rtl(folder)
        line = apply(row, folder) if row["file"] in tops else None
        seconds = 0.0
        if line is None:
            outcome, log = "gone", f"line not found: {row['old']}\n"
        else:
            row["line"] = str(line)
            ok, log = builds(folder, tops[row["file"]])
            if ok:
                outcome, seconds, log = run_test(row["test"], folder, limits[row["test"]])
            else:
                outcome = "build-error"
        row["status"] = outcome
        (WORK / f"{row['id']}.log").write_text(log)
        print(f"mutants: [{number}/{len(selected)}] {row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"{row['operator']} -> {outcome} ({seconds:.0f} s)", flush=True)
        if not args.keep:
            remove_builds(folder)
            shutil.rmtree(folder)
        write_table(rows)

    # Summarize and judge
    counts = {}
    for row in selected:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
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
    run_parser.add_argument("--timeout", type=float, help="seconds per test (default from the baseline)")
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
