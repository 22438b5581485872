#!/usr/bin/env python3
# ============================================================================
# run.py
# Applies each mutant to a copy of the RTL and runs its test
# ============================================================================

import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
TIMEOUT_S = 1200


def load(table, units, ids):
    rows = []
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if (not units or row["unit"] in units) and (not ids or row["id"] in ids):
            rows.append(row)
    return rows


def run_one(row, build):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # the line is found by its text, nearest to where it was drawn
    matches = [k for k, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return row, "line gone"
    index = min(matches, key=lambda k: abs(k + 1 - int(row["line"])))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    result = f"build/{row['test']}/results.xml"
    try:
        subprocess.run(["make", "-C", str(work), result], capture_output=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    log = work / "build" / row["test"] / "sim.log"
    if not (work / result).exists():
        return row, "no build"
    check = subprocess.run(
        [sys.executable, str(ROOT / "dv/check_results.py"), str(work / result), "--known", "/dev/null"],
        capture_output=True,
        text=True,
    )
    if log.exists() and "did not compile" in log.read_text():
        return row, "no build"
    return row, "killed" if check.returncode else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--table", default=str(TABLE.relative_to(ROOT)))
    args = parser.parse_args()
    table = ROOT / args.table
    build = ROOT / "build" / ("mutants" if table == TABLE else "cal/mutants")
    build.mkdir(parents=True, exist_ok=True)
    rows = load(table, args.units, args.ids)
    if not rows:
        print("no mutants selected")
        return 1
    with ThreadPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, build), rows))
    waived_file = table.parent / "waived.txt"
    waived = {line.split()[0] for line in waived_file.read_text().splitlines()
              if line and not line.startswith("#")} if waived_file.exists() else set()
    bad = 0
    for row, outcome in outcomes:
        note = ""
        if outcome != "killed":
            if row["id"] in waived:
                note = " (waived)"
            else:
                bad += 1
        print(f"{row['id']}  {row['unit']:<9} {outcome:<9} {row['file']}:{row['line']}  {row['test']}{note}")
    killed = sum(1 for _, outcome in outcomes if outcome == "killed")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
