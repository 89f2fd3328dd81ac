#!/usr/bin/env python3
# Planted violations of the SVA twins

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
COPY = REPO / "build" / "twin_plants"

# Progress bounds hold vacuously outside their premises, so their plant lowers
# the bound instead of forcing the check false.
BOUND_PLANTS = {
    "sched_group_taken_in_time": ("GroupWaitMax", "1"),
    "group_offered_in_time": ("OfferGapMax", "1"),
    "flow_group_taken_in_time": ("GroupWaitMax", "1"),
    "flow_beat_filled_in_time": ("FillGroupsMax", "0"),
    "flow_llrs_out_in_time": ("ResultLatencyMax", "0"),
    "flow_group_out_in_time": ("LlrsOutMax", "0"),
}

TESTS = [
    "top_square.square_4096qam",
    "top_table.multipass_backpressure",
    "top_table.mode_switching",
    "top_perf.square_rates",
    "top_perf.table_rates",
    "top_frames.empty_last_beats",
]

STATEMENT = re.compile(r"^  (\w+) :\n  assert property \((.*?)\);\n", re.S | re.M)
RECORDER = """
  // Report each planted twin once and keep running
  bit planted_fired[string];

  function automatic void planted_fire(string name);
    if (!planted_fired.exists(name)) begin
      planted_fired[name] = 1'b1;
      $display("twin fired: %s", name);
    end
  endfunction

endmodule
"""


def split_implication(body):
    depth = 0
    for index, char in enumerate(body):
        depth += {"(": 1, ")": -1, "{": 1, "}": -1}.get(char, 0)
        if depth == 0 and body[index:index + 3] in ("|->", "|=>"):
            return body[:index + 3], body[index + 3:]
    return None, body


def plant(name, body):
    if name in BOUND_PLANTS:
        old, new = BOUND_PLANTS[name]
        return body.replace(old, new), f"bound {old} lowered to {new}"
    antecedent, consequent = split_implication(body)
    if antecedent is not None:
        return f"{antecedent} 1'b0", "consequent forced false"
    return f"!({body.strip()})", "check negated"


def plant_file(path):
    plants = {}
    checker = path.stem.removeprefix("iol_").removesuffix("_sva")

    def replace(match):
        name, body = match.group(1), match.group(2)
        new_body, how = plant(name, body)
        plants[f"{checker}.{name}"] = how
        return f'  {name} :\n  assert property ({new_body})\n  else planted_fire("{checker}.{name}");\n'

    text = STATEMENT.sub(replace, path.read_text())
    head, _, _ = text.rpartition("endmodule")
    path.write_text(head + RECORDER.lstrip("\n"))
    return plants


def main():
    parser = argparse.ArgumentParser(description="Plant a violation in every SVA twin and run top-level tests")
    parser.add_argument("--tests", nargs="*", default=TESTS)
    args = parser.parse_args()

    # Copy the design and testbench, and plant every twin in the copy
    print(f"plant: copying the tree into {COPY}", flush=True)
    for folder in ("rtl", "dv"):
        shutil.rmtree(COPY / folder, ignore_errors=True)
        shutil.copytree(REPO / folder, COPY / folder, ignore=shutil.ignore_patterns("__pycache__"))
    plants = {}
    for path in sorted((COPY / "dv" / "formal").glob("iol_*_sva.sv")):
        plants.update(plant_file(path))
    print(f"plant: {len(plants)} twins planted", flush=True)

    # Run the tests in the copy and note which twins each one fires
    nodes = [f"dv/tests/test_top.py::test_top[{test}]" for test in args.tests]
    command = [sys.executable, "-m", "pytest", "-s", "-o", f"cache_dir={COPY}/pytest_cache"] + nodes
    print("plant: " + " ".join(command), flush=True)
    process = subprocess.Popen(command, cwd=COPY, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    fired = {}
    test = None
    with open(COPY / "plant.log", "w") as log:
        for line in process.stdout:
            log.write(line)
            run = re.search(r"run: (\S+) seed", line)
            if run:
                test = run.group(1)
                print(f"plant: running {test}", flush=True)
            hit = re.search(r"twin fired: ([\w.]+)", line)
            if hit and hit.group(1) not in fired:
                fired[hit.group(1)] = test
    process.wait()

    # Print the table and fail on a twin that never fired
    width = max(len(name) for name in plants)
    for name in sorted(plants):
        print(f"{name:<{width}}  {plants[name]:<34}  {fired.get(name, 'NOT FIRED')}")
    missed = [name for name in plants if name not in fired]
    print(f"plant: {len(plants) - len(missed)} of {len(plants)} twins fired", flush=True)
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
