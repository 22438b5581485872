#!/usr/bin/env python3
# ============================================================================
# check_synth.py
# Reads the synthesis reports and tabulates slack per unit
# ============================================================================

import re
import sys
from pathlib import Path

RESULT_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack")
RESULT_NOTES = ("cpu ", "peak memory ", "slacks are by ideal clocks")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
ESTIMATE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                      r"the clock of (\d+) ps is (met with (\d+) ps to spare|missed by (\d+) ps)")


def fail(message):
    print(f"synthesis report: {message}")
    sys.exit(1)


def read_results(path):
    values = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        key, _, value = line.rpartition(" ")
        if key in RESULT_KEYS:
            values[key] = float(value)
        elif not line.startswith(RESULT_NOTES):
            fail(f"unparsed line in {path.name}: {line}")
    for key in RESULT_KEYS:
        if key not in values:
            fail(f"section '{key}' missing from {path.name}")
    return values


def read_estimate(path):
    text = path.read_text()
    for code in ("SDC-002", "SDC-006"):
        if f"[{code}]" in text:
            line = next(l for l in text.splitlines() if f"[{code}]" in l)
            fail(f"constraints not applied: {line}")
    for line in text.splitlines():
        match = ESTIMATE.search(line)
        if match:
            spare = match.group(6)
            return int(spare) if spare is not None else -int(match.group(7))
    fail(f"layout estimate (FLOW-040) missing from {path.name}")


def unit_of(pin):
    first = pin.split(".", 1)[0]
    return first if first.startswith("u_") else "top"


def read_endpoints(path):
    worst = {}
    count = 0
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = ENDPOINT.match(line.strip())
        if not match:
            fail(f"unparsed line in {path.name}: {line}")
        count += 1
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        unit = unit_of(end)
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, start, end)
    if count == 0:
        fail(f"no endpoints in {path.name}")
    return worst


def main():
    out_dir = Path(sys.argv[1])
    period = float(sys.argv[2])
    results = read_results(out_dir / "results.rpt")
    worst = read_endpoints(out_dir / "endpoints.rpt")
    estimate = read_estimate(out_dir / "synth.log")
    lines = [
        f"cells                 {int(results['cells'])}",
        f"registers             {int(results['registers'])}",
        f"area                  {results['area']:.1f} um2",
        f"slack, layout estimate {estimate} ps at {period:.0f} ps (after repair)",
        f"worst slack           {results['worst slack']:.1f} ps at {period:.0f} ps (ideal clock, before repair)",
        f"total negative slack  {results['total negative slack']:.1f} ps",
        "",
        "unit            worst slack (ps)  path",
    ]
    for unit, (slack, start, end) in sorted(worst.items(), key=lambda item: item[1][0]):
        lines.append(f"{unit:<15} {slack:>16.1f}  {start} -> {end}")
    summary = "\n".join(lines)
    (out_dir / "summary.txt").write_text(summary + "\n")
    print(summary)
    if estimate < 0:
        print(f"synthesis misses {period:.0f} ps by {-estimate} ps")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
