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


def unit_result(pnr_dir, unit):
    design = f"tul_{unit}"
    base = pnr_dir / unit
    if not base.is_dir():
        raise ReportError(f"{base}: not run")
    values = read_summary(base / "reports" / "asap7" / design / "base" / "pnr_summary.txt")
    if values["design"] != design:
        raise ReportError(f"{base}: summary of {values['design']}, expected {design}")
    log_dir = base / "logs" / "asap7" / design / "base"
    values["drc"] = route_violations(log_dir / "5_2_route.log")
    values["steps"] = step_minutes(log_dir)
    return values


def main():
    parser = argparse.ArgumentParser(description="Summarise the layouts of make pnr per unit.")
    parser.add_argument("--pnr", required=True, type=Path, help="make pnr work folder")
    parser.add_argument("--steps", action="store_true", help="print the run time of every flow step")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print(f"{'unit':14} {'cells':>7} {'macros':>6} {'area um2':>9} {'unrouted':>8} {'drc':>5} "
          f"{'setup WC ps':>11} {'fail':>5} {'hold BC ps':>10} {'fail':>5} {'min':>5}  result")
    failed = False
    for unit in args.units:
        try:
            item = unit_result(args.pnr, unit)
        except ReportError as error:
            print(f"{unit:14} {error}")
            failed = True
            continue
        passed = (int(item["unrouted"]) == 0 and item["drc"] == 0
                  and float(item["setup_wc_worst_ps"]) >= 0
                  and float(item["hold_bc_worst_ps"]) >= 0)
        failed = failed or not passed
        print(f"{unit:14} {item['cells']:>7} {item['macros']:>6} {float(item['area_um2']):9.0f} "
              f"{item['unrouted']:>8} {item['drc']:5} {float(item['setup_wc_worst_ps']):11.1f} "
              f"{item['setup_wc_failing']:>5} {float(item['hold_bc_worst_ps']):10.1f} "
              f"{item['hold_bc_failing']:>5} {sum(item['steps'].values()):5.0f}  {'pass' if passed else 'FAIL'}")
        if args.steps:
            for step, minutes in item["steps"].items():
                print(f"{'':14} {step:32} {minutes:6.1f} min")
        if float(item["setup_wc_worst_ps"]) < 0:
            print(f"{'':14} setup {item['setup_wc_start']} -> {item['setup_wc_end']}")
        if float(item["hold_bc_worst_ps"]) < 0:
            print(f"{'':14} hold {item['hold_bc_start']} -> {item['hold_bc_end']}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
