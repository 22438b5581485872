#!/usr/bin/env python3
# ============================================================================
# check_results.py
# Reads cocotb result files and applies the known-issue list
# ============================================================================

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def load_known(path):
    """Known failures by test name, as (message pattern, reason)."""
    known = {}
    if path and Path(path).exists():
        for number, line in enumerate(Path(path).read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = re.fullmatch(r"(\S+) /([^/]+)/ (\S.*)", line)
            if not fields:
                sys.exit(f"{path}:{number}: not <module>.<test> /<message pattern>/ <reason>")
            try:
                pattern = re.compile(fields[2])
            except re.error as error:
                sys.exit(f"{path}:{number}: bad message pattern: {error}")
            known[fields[1]] = (pattern, fields[3])
    return known


def known_failure(known, case):
    """The listed entry of a failed case whose whole failure message matches it."""
    failure = case.find("failure")
    entry = known.get(f"{case.get('classname')}.{case.get('name')}")
    if failure is None or case.find("error") is not None or entry is None:
        return None
    return entry if entry[0].fullmatch(failure.get("message", "")) else None


# make target of each kind of job, by the job's folder under the build folder
JOB_TARGETS = (("cal/coverage/", "cal-coverage"), ("cal/mutants/", "cal-mutants"),
               ("cal/lint/", "cal-lint"), ("cal/elab/", "cal-elab"), ("cal/formal/", "cal-formal"),
               ("cal/model/", "cal-test-model"), ("cal/", "cal-test"),
               ("pix/coverage/", "pix-coverage"), ("pix/mutants/", "pix-mutants"),
               ("pix/lint/", "pix-lint"), ("pix/elab/", "pix-elab"), ("pix/formal/", "pix-formal"),
               ("pix/model/", "pix-test-model"), ("pix/", "pix-test"),
               ("coverage/", "coverage"), ("mutants/", "mutants"), ("model/", "test-model"),
               ("top/", "test-top"), ("unit/", "test-unit"))


def job_times(build):
    """Seconds of every timed job in a build folder, longest first."""
    build = Path(build)
    rows = []
    for name in ("sim.seconds", "job.seconds"):
        for stamp in build.rglob(name):
            folder = stamp.parent.relative_to(build).as_posix()
            # the copies of the mutant runs hold build folders of their own
            if re.search(r"(^|/)mutants/[^/]+/", folder):
                continue
            rows.append((folder, stamp.read_text().strip()))
    for stamp in build.rglob("*.outcome"):
        folder = stamp.relative_to(build).with_suffix("").as_posix()
        fields = stamp.read_text().split()
        rows.append((folder, fields[1] if len(fields) > 1 else "-"))

    table = []
    for folder, seconds in rows:
        target = next((name for prefix, name in JOB_TARGETS if (folder + "/").startswith(prefix)),
                      folder.split("/")[0])
        table.append((target, folder, int(seconds) if seconds.isdigit() else -1))
    table.sort(key=lambda row: -row[2])
    for target, folder, seconds in table:
        print(f"{target:<14} {folder:<78} {seconds:>6}")
    print(f"{len(table)} jobs")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", nargs="*")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--times", metavar="BUILD", help="print the seconds of every job instead")
    args = parser.parse_args()
    if args.times:
        return job_times(args.times)
    if not args.results:
        parser.error("no results files given")
    known = load_known(args.known)

    passed, failed, known_failed, missing = 0, [], [], []
    for result in args.results:
        path = Path(result)
        if not path.exists():
            missing.append(result)
            continue
        code_file = path.with_name("sim.rc")
        code = code_file.read_text().strip() if code_file.exists() else "missing"
        if code != "0":
            name = f"{path.parent.name}.simulator"
            log = path.with_name("sim.log")
            errors = [l for l in log.read_text().splitlines() if l.startswith("ERROR")] if log.exists() else []
            for line in errors[:5]:
                print(f"  {line}")
            failed.append(f"{name} (exit {code})")
        try:
            cases = list(ET.parse(path).getroot().iter("testcase"))
        except ET.ParseError:
            cases = []
        if not cases:
            missing.append(result)
        for case in cases:
            name = f"{case.get('classname')}.{case.get('name')}"
            bad = case.find("failure") is not None or case.find("error") is not None
            entry = known_failure(known, case) if bad else None
            if not bad:
                passed += 1
            elif entry:
                known_failed.append((name, entry[1]))
            else:
                failed.append(name)

    for name in failed:
        print(f"FAIL {name}")
    for name, reason in known_failed:
        print(f"KNOWN {name}: {reason}")
    for result in missing:
        print(f"NO TESTS RAN {result}")
    if known_failed:
        print(f"known issues: {len(known_failed)} failing tests listed in {args.known}")
    print(f"{passed} passed, {len(failed) + len(missing)} failed")
    return 1 if failed or missing else 0


if __name__ == "__main__":
    sys.exit(main())
