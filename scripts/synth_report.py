#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

UNITS = {
    "u_enqueue": "enqueue",
    "u_buffer_mgr": "buffer manager",
    "u_gate_engine": "gate engine",
    "u_shaper_bank": "shaper",
    "u_tx_select": "selection",
    "u_preempt_ctrl": "preemption controller",
    "u_regfile": "register file",
}


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


def unit_of(point):
    if "/" not in point:
        return "port" if re.fullmatch(r"[a-z]\w*_n?[io](\[\d+\])?", point) else "top level"
    return UNITS.get(point.split("/")[0], "top level")


# CELL COUNTS
def module_cells(stat_text, stat_path):
    """Local cell count of every module section, macros included."""
    counts = {}
    module = None
    total = None
    for line in stat_text.splitlines():
        header = re.match(r"=== (.+) ===$", line.strip())
        if header:
            module = header.group(1)
            continue
        cells = re.match(r"\s*(\d+)\s+\S+\s+cells$", line)
        if module == "design hierarchy" and cells:
            total = int(cells.group(1))
        elif module and cells and module not in counts:
            counts[module] = int(cells.group(1))
    if not counts or total is None:
        raise ReportError(f"{stat_path}: no module cell counts or no design total")

    if sum(counts.values()) != total:
        raise ReportError(f"{stat_path}: module counts add up to {sum(counts.values())}, "
                          f"the design holds {total}")

    # A module kept below a unit would drop out of the unit counts.
    if len(counts) != len(UNITS) + 1:
        raise ReportError(f"{stat_path}: {len(counts)} modules kept, expected the units and the top")
    return counts


def module_macros(netlist_text):
    """fakeram7 and fakeregfile instances per module of the hierarchical netlist."""
    macros = {}
    for body in re.split(r"^module ", netlist_text, flags=re.MULTILINE)[1:]:
        name = body.split("(")[0].strip().lstrip("\\")
        found = re.findall(r"^\s*((?:fakeram7|fakeregfile)_\w+)\s+\S+", body, re.MULTILINE)
        if found:
            macros[name] = found
    return macros


def unit_rows(counts, macros, stat_path):
    rows = []
    instances = list(UNITS.items()) + [("", "top level")]
    for instance, unit in instances:
        if instance:
            module = next((name for name in counts if name.endswith("." + instance)), None)
        else:
            module = "tul_sched_top" if "tul_sched_top" in counts else None
        if module is None:
            raise ReportError(f"{stat_path}: no module for {unit}")
        unit_macros = macros.get(module, [])
        rows.append((unit, counts[module] - len(unit_macros), unit_macros))
    return rows


# TIMING
def parse_timing(text, path):
    endpoints = [(float(slack), pin) for slack, pin in
                 re.findall(r"^endpoint (-?[\d.]+) (\S+)$", text, re.MULTILINE)]
    if not endpoints:
        raise ReportError(f"{path}: no endpoint lines")

    paths = []
    for block in re.split(r"\n(?=Startpoint:)", text)[1:]:
        group = re.search(r"^Path Group: (\S+)", block, re.MULTILINE)
        data = block.split("data arrival time")[0]
        pins = re.findall(r"^\s*(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+\s+[\^v]\s+(\S+)\s+\(\S+\)$",
                          data, re.MULTILINE)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.MULTILINE)
        if not group or not pins or not slack:
            raise ReportError(f"{path}: unparsed path\n{block[:400]}")
        instances = []
        for pin in pins:
            instance = pin.rsplit("/", 1)[0] if "/" in pin else pin
            if instance not in instances:
                instances.append(instance)
        route = []
        for instance in instances:
            unit = unit_of(instance)
            if not route or route[-1] != unit:
                route.append(unit)
        paths.append({"group": group.group(1), "slack": float(slack.group(1)),
                      "cells": max(len(instances) - 2, 0), "start": pins[0], "end": pins[-1],
                      "route": " > ".join(route)})
    if not paths:
        raise ReportError(f"{path}: no path")
    worst = min(slack for slack, _ in endpoints)
    if abs(min(item["slack"] for item in paths) - worst) > 0.01:
        raise ReportError(f"{path}: worst reported path is not the worst endpoint")
    return endpoints, paths


def print_timing(title, timing, margin=None):
    endpoints, paths = timing
    failing = [slack for slack, _ in endpoints if slack < 0]
    print(f"{title}: worst slack {min(slack for slack, _ in endpoints):.1f} ps, "
          f"total negative slack {sum(failing):.1f} ps, {len(failing)} of {len(endpoints)} "
          f"endpoints failing")

    by_unit = {}
    for slack, pin in endpoints:
        by_unit.setdefault(unit_of(pin), []).append(slack)
    close = f"under {margin:.0f}" if margin is not None else ""
    print(f"  {'endpoint unit':22} {'worst ps':>9} {'failing':>8} {close:>10} {'endpoints':>10}")
    for unit, slacks in sorted(by_unit.items(), key=lambda item: min(item[1])):
        count = sum(s < margin for s in slacks) if margin is not None else ""
        print(f"  {unit:22} {min(slacks):9.1f} {sum(s < 0 for s in slacks):8}"
              f" {count:>10} {len(slacks):10}")

    print("  worst path of each group (slack in ps, cells between start and end):")
    shown = set()
    for item in sorted(paths, key=lambda entry: entry["slack"]):
        if item["group"] in shown:
            continue
        shown.add(item["group"])
        print(f"  {item['group']:13} {item['slack']:8.1f} {item['cells']:3}  {item['route']}")
        print(f"  {'':27}{item['start']}")
        print(f"  {'':27}-> {item['end']}")


def main():
    parser = argparse.ArgumentParser(
        description="Summarise the synthesis and timing reports of make synth.")
    parser.add_argument("--reports", required=True, type=Path, help="flow reports folder")
    parser.add_argument("--results", required=True, type=Path, help="flow results folder")
    parser.add_argument("--margin", type=float, default=1000.0,
                        help="setup slack in ps under which an endpoint is counted as close")
    args = parser.parse_args()

    try:
        stat_path = args.reports / "synth_stat.txt"
        counts = module_cells(read_report(stat_path), stat_path)
        netlist_path = args.results / "1_2_yosys.v"
        macros = module_macros(read_report(netlist_path))
        if not macros:
            raise ReportError(f"{netlist_path}: no fakeram7 or fakeregfile instance")
        rows = unit_rows(counts, macros, stat_path)

        check_path = args.reports / "synth_check_setup.rpt"
        check = read_report(check_path).strip()
        if check:
            raise ReportError(f"{check_path}: constraint problems\n{check}")

        repair_path = args.reports / "synth_hold_repair.rpt"
        repair = re.search(r"^hold buffers inserted (\d+)$", read_report(repair_path), re.MULTILINE)
        if not repair:
            raise ReportError(f"{repair_path}: no count of hold buffers")

        checks = []
        for title, name, margin in (("setup at WC", "synth_setup_wc.rpt", args.margin),
                                    ("setup at BC", "synth_setup_bc.rpt", args.margin),
                                    ("hold at WC", "synth_hold_wc.rpt", None),
                                    ("hold at BC", "synth_hold_bc.rpt", None)):
            path = args.reports / name
            checks.append((title, parse_timing(read_report(path), path), margin))
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 2

    print("cells per unit:")
    print(f"  {'unit':22} {'std cells':>9}  macros")
    for unit, cells, unit_macros in rows:
        kinds = sorted(set(unit_macros))
        listed = ", ".join(f"{unit_macros.count(kind)} {kind}" for kind in kinds)
        print(f"  {unit:22} {cells:9}  {listed}")
    print(f"  {'total':22} {sum(row[1] for row in rows):9}  "
          f"{sum(len(row[2]) for row in rows)}")

    print(f"hold buffers inserted before timing: {repair.group(1)}")

    failed = False
    for title, timing, margin in checks:
        print()
        print_timing(title, timing, margin)
        failed = failed or min(slack for slack, _ in timing[0]) < 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
