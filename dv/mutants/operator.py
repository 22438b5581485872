#!/usr/bin/env python3
# ============================================================================
# operator.py
# Picks the fault of each drawn line from a fixed operator list
# ============================================================================

import re
import sys

# first operator that applies wins
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\s)>=(?=\s)", ">"),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=[^<\s])\s<\s", " <= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!(?=\w)", ""),
]

TESTS = {
    "align": "top/test_top_review",
    "ident": "unit/ident",
    "dispatch": "top/test_top_random",
    "gather": "unit/gather",
    "track": "unit/track",
    "decision": "top/test_top_random",
    "regs": "top/test_top_reset",
    "spy": "top/test_top_review",
}


# calorimeter trigger, by file stem after vmt_cal_
CAL_TESTS = {
    "align": "cal/unit/align",
    "lane_fifo": "cal/unit/align",
    "grid": "cal/top/test_cal_random",
    "egamma": "cal/unit/egamma",
    "jet": "cal/unit/jet",
    "sort": "cal/unit/sort",
    "sums": "cal/top/test_cal_random",
    "frame": "cal/top/test_cal_random",
    "regs": "cal/top/test_cal_regs",
    "spy": "cal/top/test_cal_spy",
}


# pixel readout, by file stem after vmt_pix_, longer stems first
PIX_TESTS = {
    "region": "pix/unit/core",
    "core": "pix/unit/core",
    "column_fifo": "pix/top/test_pix_smoke",
    "column": "pix/top/test_pix_smoke",
    "bx": "pix/top/test_pix_strobe",
    "trigger_tags": "pix/top/test_pix_refusal",
    "trigger": "pix/top/test_pix_refusal",
    "builder": "pix/unit/builder",
    "regs_counter": "pix/unit/regs_counter",
    "regs": "pix/top/test_pix_regs",
}


def cal_unit_of(path):
    name = path.split("/")[-1].removeprefix("vmt_cal_").removesuffix(".sv")
    for unit in CAL_TESTS:
        if name.startswith(unit):
            return unit
    return name


def pix_unit_of(path):
    name = path.split("/")[-1].removeprefix("vmt_pix_").removesuffix(".sv")
    for unit in PIX_TESTS:
        if name.startswith(unit):
            return unit
    return name


def unit_of(path):
    name = path.split("/")[-1].removeprefix("vmt_").removesuffix(".sv")
    for unit in ("align", "ident", "dispatch", "gather", "track", "pt_lut", "decision", "regs", "spy", "lane_fifo"):
        if name.startswith(unit):
            return {"pt_lut": "track", "lane_fifo": "align"}.get(unit, unit)
    return name


def main():
    picks, next_id = sys.argv[1], int(sys.argv[2])
    prefix = sys.argv[3] if len(sys.argv) > 3 else "M"
    for entry in open(picks).read().splitlines():
        klass, path, number, text = entry.split(":", 3)
        for pattern, replacement in OPERATORS:
            new, done = re.subn(pattern, replacement, text, count=1)
            if done:
                break
        else:
            continue
        if prefix == "C":
            unit = cal_unit_of(path)
            test = CAL_TESTS[unit]
        elif prefix == "P":
            unit = pix_unit_of(path)
            test = PIX_TESTS[unit]
        else:
            unit = unit_of(path)
            test = TESTS[unit]
        print(f"{prefix}{next_id:02d}\t{unit}\t{path}\t{number}\t{klass}\t{text.strip()}\t{new.strip()}\t{test}")
        next_id += 1


if __name__ == "__main__":
    main()
