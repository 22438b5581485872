#!/usr/bin/env python3
# ============================================================================
# check_pnr.py
# Reads the layout and equivalence reports of each unit
# ============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
SIGNOFF_KEYS = tuple(f"{check} {corner}" for corner in CORNERS for check in CHECKS) + (
    "nets routed", "nets unrouted", "cells", "area")
SIGNOFF_LINE = re.compile(
    r"^(setup|hold|recovery|removal|nets|cells|area)\s*(WC|BC|routed|unrouted)?\s+(-?[\d.]+)$")
DRC_LINE = re.compile(r"^(violation type:|\s*srcs:|\s*congestion information:|\s*bbox = |\s*comment:)")
VERDICT = re.compile(r"Verdict: (\S+) \(exit (\d+)\)")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    values = {}
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            raise ReportError(f"unparsed line in {path.name}: {line}")
        key = " ".join(word for word in match.group(1, 2) if word)
        values[key] = float(match.group(3))
    for key in SIGNOFF_KEYS:
        if key not in values:
            raise ReportError(f"'{key}' missing from {path.name}")
    return values


def read_wiring(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    match = re.fullmatch(r"wiring faults (\d+)\n?", path.read_text())
    if not match:
        raise ReportError(f"unparsed {path.name}")
    return int(match.group(1))


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    count = 0
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"unparsed line in {path.name}: {line}")
        if line.startswith("violation type:"):
            count += 1
    return count


def read_job(unit_dir, job):
    rc_file = unit_dir / f"{job}.rc"
    out_file = unit_dir / f"{job}.out"
    if not rc_file.is_file() or not out_file.is_file():
        raise ReportError(f"result of {job} missing in {unit_dir}")
    code = int(rc_file.read_text().strip())
    verdicts = VERDICT.findall(out_file.read_text())
    if not verdicts:
        raise ReportError(f"no verdict in {out_file}")
    verdict, verdict_code = verdicts[-1]
    if int(verdict_code) != code:
        raise ReportError(f"verdict exit {verdict_code} differs from exit code {code}")
    return verdict, code


# A unit proved in parts has one job for its top, with the parts as boxes, and
# one eq_PART job for each part. Every job must pass.
def read_equivalence(unit_dir):
    jobs = sorted(path.stem for path in unit_dir.glob("eq*.yaml"))
    if "eq" not in jobs:
        raise ReportError(f"equivalence job missing in {unit_dir}")
    results = [(job, *read_job(unit_dir, job)) for job in jobs]
    failed = [(job, verdict, code) for job, verdict, code in results if code != 0]
    if failed:
        job, verdict, code = failed[0]
        return verdict if len(jobs) == 1 else f"{verdict} ({job})", code
    verdict = results[0][1]
    if len(jobs) > 1:
        parts = ", ".join(job.removeprefix("eq_") for job in jobs if job != "eq")
        verdict = f"{verdict} in parts (top, {parts})"
    return verdict, 0


def check_unit(root, unit):
    unit_dir = root / unit
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    values = read_signoff(reports / "6_signoff.rpt")
    wiring = read_wiring(reports / "5_route_wiring.rpt")
    route_drc = count_drc(reports / "5_route_drc.rpt")
    final_drc = count_drc(reports / "6_signoff_drc.rpt")
    verdict, code = read_equivalence(unit_dir)

    faults = []
    for corner in CORNERS:
        for check in CHECKS:
            slack = values[f"{check} {corner}"]
            if slack < 0:
                faults.append(f"{check} slack {slack:.1f} ps at {corner}")
    if values["nets unrouted"] > 0:
        faults.append(f"{values['nets unrouted']:.0f} unrouted nets")
    if wiring > 0:
        faults.append(f"{wiring} wiring faults")
    if route_drc or final_drc:
        faults.append(f"DRC violations: {route_drc} by the router, {final_drc} in the final layout")
    if code != 0:
        faults.append(f"equivalence {verdict} (exit {code})")

    slacks = " ".join(f"{values[f'{check} {corner}']:>8.1f}" for check in CHECKS for corner in CORNERS)
    row = (f"{unit:<11} {values['cells']:>8.0f} {values['area']:>9.1f} {slacks} "
           f"{max(route_drc, final_drc):>4d} {values['nets routed']:>8.0f} {values['nets unrouted']:>5.0f}  {verdict}")
    return row, faults


def main():
    root = Path(sys.argv[1])
    units = sys.argv[2:]
    slack_heads = " ".join(f"{f'{check[:5]} {corner}':>8}" for check in CHECKS for corner in CORNERS)
    lines = [f"unit           cells  area um2 {slack_heads}  DRC   routed unrtd  equivalence"]
    failed = False
    for unit in units:
        try:
            row, faults = check_unit(root, unit)
        except (ReportError, ValueError) as error:
            row, faults = f"{unit:<11} report unreadable", [str(error)]
        lines.append(row)
        for fault in faults:
            lines.append(f"    {unit}: {fault}")
        failed = failed or bool(faults)
    print("\n".join(lines))
    if len(units) > 1:
        (root / "summary.txt").write_text("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
