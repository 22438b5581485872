#!/usr/bin/env python3
# ============================================================================
# check_synth.py
# Reads the synthesis reports and tabulates slack per unit
# ============================================================================

import re
import sys
from pathlib import Path

UNITS = ("u_align", "u_ident", "u_dispatch", "u_gather", "u_track_pool", "u_decision",
         "u_regs", "u_spy", "top")
RESULT_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack")
RESULT_NOTES = ("cpu ", "peak memory ", "slacks are by ideal clocks")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
ESTIMATE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                      r"the clock of (\d+) ps is (met with (\d+) ps to spare|missed by (\d+) ps)")
ENDPOINT_LIMIT = 1000000

# The endpoint report rounds every slack to four digits, so a sum of them
# may drift from the reported total by that much per endpoint.
ROUNDING_PS = 0.0001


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


def read_estimate(path, period):
    text = path.read_text()
    for code in ("SDC-002", "SDC-006"):
        if f"[{code}]" in text:
            line = next(l for l in text.splitlines() if f"[{code}]" in l)
            fail(f"constraints not applied: {line}")
    for line in text.splitlines():
        match = ESTIMATE.search(line)
        if match:
            if int(match.group(4)) != period:
                fail(f"layout estimate is at {match.group(4)} ps, not {period} ps")
            spare = match.group(6)
            return int(spare) if spare is not None else -int(match.group(7))
    fail(f"layout estimate (FLOW-040) missing from {path.name}")


def read_waivers(path):
    waivers = []
    if not path.exists():
        fail(f"waiver file {path} missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        pattern, _, reason = line.partition(" ")
        if not reason.strip():
            fail(f"{path.name} line {number}: waiver without a reason")
        # Endpoint names are full of brackets, so only * is a wildcard.
        regex = re.compile(".*".join(re.escape(part) for part in pattern.split("*")))
        waivers.append({"pattern": pattern, "regex": regex, "reason": reason.strip(),
                        "endpoints": []})
    return waivers


def unit_of(pin, units):
    first = pin.split(".", 1)[0]
    return first if first in units else "top"


def read_endpoints(path):
    endpoints = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = ENDPOINT.match(line.strip())
        if not match:
            fail(f"unparsed line in {path.name}: {line}")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    if not endpoints:
        fail(f"no endpoints in {path.name}")
    if len(endpoints) >= ENDPOINT_LIMIT:
        fail(f"{path.name} holds {len(endpoints)} endpoints and may be cut off")
    return endpoints


# ----------------------------------------------------------------------------
# Slack per unit
# ----------------------------------------------------------------------------
def tabulate(endpoints, waivers, names):
    units = {unit: {"worst": None, "tns": 0.0, "failing": 0, "waived": 0} for unit in names}
    open_endpoints = []
    for end, slack, start in endpoints:
        unit = units[unit_of(end, names)]
        if unit["worst"] is None or slack < unit["worst"][0]:
            unit["worst"] = (slack, start, end)
        if slack >= 0:
            continue
        unit["tns"] += slack
        unit["failing"] += 1
        waiver = next((w for w in waivers if w["regex"].fullmatch(end)), None)
        if waiver is None:
            open_endpoints.append((slack, start, end))
        else:
            waiver["endpoints"].append((slack, end))
            unit["waived"] += 1
    for name, unit in units.items():
        if unit["worst"] is None:
            fail(f"no endpoint of {name} in the endpoint report")
    return units, open_endpoints


def main():
    out_dir = Path(sys.argv[1])
    period = int(sys.argv[2])
    waivers = read_waivers(Path(sys.argv[3])) if len(sys.argv) > 3 else []
    names = tuple(sys.argv[4].split(",")) + ("top",) if len(sys.argv) > 4 else UNITS
    results = read_results(out_dir / "results.rpt")
    endpoints = read_endpoints(out_dir / "endpoints.rpt")
    estimate = read_estimate(out_dir / "synth.log", period)
    units, open_endpoints = tabulate(endpoints, waivers, names)

    # endpoint list against the totals
    worst = min(slack for _, slack, _ in endpoints)
    tns = sum(unit["tns"] for unit in units.values())
    failing = sum(unit["failing"] for unit in units.values())
    if abs(worst - results["worst slack"]) > ROUNDING_PS:
        fail(f"worst endpoint {worst:.1f} ps differs from the worst slack "
             f"{results['worst slack']:.1f} ps")
    if abs(tns - results["total negative slack"]) > ROUNDING_PS * (failing + 1):
        fail(f"endpoint slacks sum to {tns:.1f} ps, not the total negative slack "
             f"{results['total negative slack']:.1f} ps")

    # summary
    lines = [
        f"cells                  {int(results['cells'])}",
        f"registers              {int(results['registers'])}",
        f"area                   {results['area']:.1f} um2",
        f"endpoints              {len(endpoints)}",
        f"slack, layout estimate {estimate} ps at {period} ps (after repair)",
        f"worst slack            {results['worst slack']:.1f} ps at {period} ps (ideal clock, before repair)",
        f"total negative slack   {results['total negative slack']:.1f} ps (before repair)",
        "",
        "unit          worst slack (ps)     TNS (ps)  failing  waived  worst path",
    ]
    for name in names:
        unit = units[name]
        slack, start, end = unit["worst"]
        lines.append(f"{name:<13} {slack:>16.1f} {unit['tns']:>12.1f} {unit['failing']:>8} "
                     f"{unit['waived']:>7}  {start} -> {end}")
    for waiver in waivers:
        lines.append("")
        lines.append(f"waiver {waiver['pattern']}: {waiver['reason']}")
        for slack, end in sorted(waiver["endpoints"]):
            lines.append(f"  waived {slack:>10.1f}  {end}")
    summary = "\n".join(lines)
    (out_dir / "summary.txt").write_text(summary + "\n")
    print(summary)

    # verdict
    status = 0
    for waiver in waivers:
        if not waiver["endpoints"]:
            print(f"waiver {waiver['pattern']} matches no failing endpoint")
            status = 1
    if open_endpoints:
        print(f"{len(open_endpoints)} endpoints have negative slack before repair, "
              f"{sum(s for s, _, _ in open_endpoints):.1f} ps in total, worst "
              f"{min(open_endpoints)[0]:.1f} ps")
        status = 1
    if estimate < 0:
        print(f"synthesis misses {period} ps by {-estimate} ps")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
