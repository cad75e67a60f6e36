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


def layout_result(pnr_dir, part):
    design = f"tul_{part}"
    base = pnr_dir / part
    if not base.is_dir():
        raise ReportError(f"{base}: not run")
    reports = base / "reports" / "asap7" / design / "base"
    values = read_summary(reports / "pnr_summary.txt")
    if values["design"] != design:
        raise ReportError(f"{base}: summary of {values['design']}, expected {design}")
    values["check"] = constraint_problems(reports / "pnr_check_setup.rpt")
    log_dir = base / "logs" / "asap7" / design / "base"
    values["drc"] = route_violations(log_dir / "5_2_route.log")
    values["steps"] = step_minutes(log_dir)
    return values


def uncovered(rtl_dir, parts):
    """Modules placed by the top or the gate engine that no part lays out."""
    missing = []
    for holder in ("tul_sched_top", "tul_gate_engine"):
        text = (rtl_dir / f"{holder}.sv").read_text()
        for module in re.findall(r"^\s*tul_(\w+)\s+(?:#\(|u_\w+\s*\()", text, re.MULTILINE):
            if module != "gate_engine" and module not in parts:
                missing.append(f"tul_{module} in {holder}")
    return missing


def main():
    parser = argparse.ArgumentParser(description="Summarise the layouts of make pnr.")
    parser.add_argument("--pnr", required=True, type=Path, help="make pnr work folder")
    parser.add_argument("--rtl", required=True, type=Path, help="RTL folder, to check coverage")
    parser.add_argument("--only", action="store_true", help="the parts given are a subset")
    parser.add_argument("parts", nargs="+")
    args = parser.parse_args()

    failed = False
    if not args.only:
        missing = uncovered(args.rtl, args.parts)
        if missing:
            print(f"pnr: laid out in no part: {', '.join(missing)}")
            failed = True

    print(f"{'part':15} {'cells':>7} {'macros':>6} {'area um2':>9} {'unrouted':>8} {'drc':>4} "
          f"{'setup WC':>9} {'setup BC':>9} {'hold WC':>8} {'hold BC':>8} {'min':>5}  result")
    for part in args.parts:
        try:
            item = layout_result(args.pnr, part)
        except ReportError as error:
            print(f"{part:15} FAIL {error}")
            failed = True
            continue
        passed = (int(item["unrouted"]) == 0 and item["drc"] == 0 and not item["check"]
                  and all(float(item[f"{name}_worst_ps"]) >= 0 for name, _ in CHECKS))
        failed = failed or not passed
        slacks = " ".join(f"{float(item[f'{name}_worst_ps']):{9 if name.startswith('setup') else 8}.1f}"
                          for name, _ in CHECKS)
        print(f"{part:15} {item['cells']:>7} {item['macros']:>6} {float(item['area_um2']):9.0f} "
              f"{item['unrouted']:>8} {item['drc']:4} {slacks} "
              f"{sum(item['steps'].values()):5.0f}  {'pass' if passed else 'FAIL'}")
        for name, title in CHECKS:
            if float(item[f"{name}_worst_ps"]) < 0:
                print(f"{'':15} {title}: {item[f'{name}_failing']} of {item[f'{name}_endpoints']} "
                      f"endpoints failing, {item[f'{name}_start']} -> {item[f'{name}_end']}")
        if item["check"]:
            print(f"{'':15} constraint problems:\n{item['check']}")
    print(f"pnr: {'FAIL' if failed else 'pass'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
