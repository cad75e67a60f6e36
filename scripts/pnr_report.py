#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CHECKS = (("setup_wc", "setup at WC"), ("setup_bc", "setup at BC"),
          ("hold_wc", "hold at WC"), ("hold_bc", "hold at BC"))
KEYS = ("design", "cells", "macros", "area_um2", "nets", "unrouted") + tuple(
    f"{name}_{field}" for name, _ in CHECKS
    for field in ("worst_ps", "failing", "endpoints", "start", "end"))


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


def constraint_problems(path):
    """The constraint check must exist and be empty."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().strip()


def layout_result(pnr_dir):
    design = "tul_sched_top"
    reports = pnr_dir / "reports" / "asap7" / design / "base"
    values = read_summary(reports / "pnr_summary.txt")
    if values["design"] != design:
        raise ReportError(f"{pnr_dir}: summary of {values['design']}, expected {design}")
    values["check"] = constraint_problems(reports / "pnr_check_setup.rpt")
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
    passed = (int(item["unrouted"]) == 0 and item["drc"] == 0 and not item["check"]
              and all(float(item[f"{name}_worst_ps"]) >= 0 for name, _ in CHECKS))
    print(f"cells {item['cells']}, macros {item['macros']}, area {float(item['area_um2']):.0f} um2")
    print(f"unrouted nets {item['unrouted']}, router DRC violations {item['drc']}")
    for name, title in CHECKS:
        print(f"{title} {float(item[f'{name}_worst_ps']):.1f} ps, {item[f'{name}_failing']} of "
              f"{item[f'{name}_endpoints']} endpoints failing, "
              f"{item[f'{name}_start']} -> {item[f'{name}_end']}")
    if item["check"]:
        print(f"constraint problems:\n{item['check']}")
    for step, minutes in item["steps"].items():
        print(f"  {step:32} {minutes:6.1f} min")
    print(f"pnr: {'pass' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
