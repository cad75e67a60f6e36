#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

KEYS = ("design", "cells", "macros", "area_um2", "nets", "unrouted",
        "setup_wc_worst_ps", "setup_wc_failing", "setup_wc_endpoints", "setup_wc_start", "setup_wc_end",
        "hold_bc_worst_ps", "hold_bc_failing", "hold_bc_endpoints", "hold_bc_start", "hold_bc_end")


class ReportError(Exception):
    pass


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    values = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key not in KEYS or not value:
            raise ReportError(f"{path}: unparsed line '{line}'")
        values[key] = value
    missing = [key for key in KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def route_violations(log_path):
    """The router's violation count after its last iteration."""
    if not log_path.is_file():
        raise ReportError(f"{log_path}: missing")
    counts = re.findall(r"Number of violations = (\d+)", log_path.read_text())
    if not counts:
        raise ReportError(f"{log_path}: no violation count")
    return int(counts[-1])


def step_minutes(log_dir):
    """Wall-clock minutes of every flow step, from the closing line of its log."""
    steps = {}
    for log in sorted(log_dir.glob("[0-9]_*.log")):
        times = re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", log.read_text())
        if not times:
            raise ReportError(f"{log}: no elapsed time")
        hours, minutes, seconds = times[-1]
        steps[log.stem] = int(hours or 0) * 60 + int(minutes) + float(seconds) / 60
    if not steps:
        raise ReportError(f"{log_dir}: no step logs")
    return steps


def layout_result(pnr_dir):
    design = "tul_sched_top"
    values = read_summary(pnr_dir / "reports" / "asap7" / design / "base" / "pnr_summary.txt")
    if values["design"] != design:
        raise ReportError(f"{pnr_dir}: summary of {values['design']}, expected {design}")
    log_dir = pnr_dir / "logs" / "asap7" / design / "base"
    values["drc"] = route_violations(log_dir / "5_2_route.log")
    values["steps"] = step_minutes(log_dir)
    return values


def main():
    parser = argparse.ArgumentParser(description="Summarise the layout of make pnr.")
    parser.add_argument("--pnr", required=True, type=Path, help="make pnr work folder")
    args = parser.parse_args()

    try:
        item = layout_result(args.pnr)
    except ReportError as error:
        print(f"pnr: {error}")
        return 1
    passed = (int(item["unrouted"]) == 0 and item["drc"] == 0
              and float(item["setup_wc_worst_ps"]) >= 0
              and float(item["hold_bc_worst_ps"]) >= 0)
    print(f"cells {item['cells']}, macros {item['macros']}, area {float(item['area_um2']):.0f} um2")
    print(f"unrouted nets {item['unrouted']}, router DRC violations {item['drc']}")
    print(f"setup at WC {float(item['setup_wc_worst_ps']):.1f} ps, {item['setup_wc_failing']} of "
          f"{item['setup_wc_endpoints']} endpoints failing, {item['setup_wc_start']} -> {item['setup_wc_end']}")
    print(f"hold at BC {float(item['hold_bc_worst_ps']):.1f} ps, {item['hold_bc_failing']} of "
          f"{item['hold_bc_endpoints']} endpoints failing, {item['hold_bc_start']} -> {item['hold_bc_end']}")
    for step, minutes in item["steps"].items():
        print(f"  {step:32} {minutes:6.1f} min")
    print(f"pnr: {'pass' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
