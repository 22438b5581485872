#!/usr/bin/env python3
# ============================================================================
# run.py
# Applies each mutant to a copy of the RTL and runs its test
# ============================================================================

import argparse
import os
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"

# A hang ends by the testbench's cycle watchdog, within half an hour even on a
# loaded machine, so this limit only stops a simulator that no longer advances.
TIMEOUT_S = 3600


def load(table, ids):
    rows = []
    lines = [line for line in table.read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if not ids or row["id"] in ids:
            rows.append(row)
    return rows


def test_of(row):
    """Splits the test column into the module's result folder and the case, if any."""
    folder, _, case = row["test"].partition(".")
    return folder, case


def case_outcome(result, case):
    """killed, survived or no test, from the results file and the simulator's exit code."""
    try:
        cases = list(ET.parse(result).getroot().iter("testcase"))
    except ET.ParseError:
        return "no test"
    if case:
        cases = [c for c in cases if c.get("name") == case]
    if not cases:
        return "no test"
    code_file = result.with_name("sim.rc")
    code = code_file.read_text().strip() if code_file.exists() else "missing"
    failed = any(c.find("failure") is not None or c.find("error") is not None for c in cases)
    if failed or code != "0":
        log = result.with_name("sim.log")
        if log.exists() and "cycle watchdog" in log.read_text(errors="replace"):
            return "watchdog"
        return "killed"
    return "survived"


def run_one(row, build):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", "build-*", ".git", "__pycache__"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # the line is found by its text, nearest to where it was drawn
    matches = [k for k, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda k: abs(k + 1 - int(row["line"])))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    # The copy runs one simulation in the job slot of its caller, so it gets
    # no share of the caller's jobserver.
    folder, case = test_of(row)
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env.pop("COCOTB_TEST_FILTER", None)
    if case:
        env["COCOTB_TEST_FILTER"] = f"[.]{case}$"
    result = work / "build" / folder / "results.xml"
    try:
        subprocess.run(["make", "-j1", "-C", str(work), "BUILD=build", f"build/{folder}/results.xml"],
                       env=env, capture_output=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "timeout"
    log = result.with_name("sim.log")
    if not result.exists() or (log.exists() and "did not compile" in log.read_text(errors="replace")):
        return "no build"
    return case_outcome(result, case)


def waived_ids(table):
    waived_file = table.parent / "waived.txt"
    if not waived_file.exists():
        return set()
    return {line.split()[0] for line in waived_file.read_text().splitlines()
            if line and not line.startswith("#")}


def report(rows, build, table):
    waived = waived_ids(table)
    bad = 0
    caught = 0
    for row in rows:
        outcome_file = build / f"{row['id']}.outcome"
        outcome = outcome_file.read_text().split()[0] if outcome_file.exists() else "not run"
        seconds = outcome_file.read_text().split()[1] if outcome_file.exists() else "-"
        note = ""
        if outcome in ("killed", "watchdog"):
            caught += 1
        elif row["id"] in waived:
            note = " (waived)"
        else:
            bad += 1
        print(f"{row['id']}  {row['unit']:<9} {outcome:<9} {seconds:>5} s  {row['file']}:{row['line']}  "
              f"{row['test']}{note}")
    print(f"{caught} killed, {bad} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--table", default=str(TABLE.relative_to(ROOT)))
    parser.add_argument("--build", help="folder of the copies and outcomes")
    parser.add_argument("--report", action="store_true", help="summarise the outcomes only")
    args = parser.parse_args()
    table = ROOT / args.table
    default_build = "build/mutants" if table == TABLE else "build/cal/mutants"
    build = ROOT / (args.build or default_build)
    build.mkdir(parents=True, exist_ok=True)
    rows = load(table, args.ids)
    if not rows:
        print("no mutants selected")
        return 1

    # Each run leaves its outcome and seconds beside the copy and passes, so
    # that make goes on with the other mutants. The report reads them all.
    if args.report:
        return report(rows, build, table)
    for row in rows:
        outcome_file = build / f"{row['id']}.outcome"
        outcome_file.unlink(missing_ok=True)
        start = time.monotonic()
        outcome = run_one(row, build)
        outcome_file.write_text(f"{outcome} {time.monotonic() - start:.0f}\n")
        print(f"{row['id']}  {outcome}  {row['test']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
