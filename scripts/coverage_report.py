#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import KNOWN_LIST, read_known  # noqa: E402

EXCLUSIONS = Path("dv/coverage/exclusions.tsv")
COVER_EXCLUSIONS = Path("dv/coverage/cover_exclusions.tsv")
COVER_MODULE = "dv/tb/tul_tb_cover.sv"
TEST_PLAN = Path("doc/testplan.rst")
PLAN_SECTION = "Cover points"
KNOWN_NAME = "coverage"
TARGET_PERCENT = 90.0

# Branch records that Verilator writes for each basic block are line coverage, not branches
BLOCK_RECORD = "block"


def read_exclusions():
    """Rows of 'FILE<tab>LINES<tab>reason'; LINES is *, N or N-M. FILE may be a glob."""
    rows = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"{EXCLUSIONS}:{number}: expected 'FILE<tab>LINES<tab>reason'")
        pattern, lines, _ = fields
        if lines == "*":
            span = None
        else:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            if not match:
                sys.exit(f"{EXCLUSIONS}:{number}: LINES must be *, N or N-M")
            span = (int(match.group(1)), int(match.group(2) or match.group(1)))
        rows.append((number, pattern, span))
    return rows


def excluded(rows, path, line, used):
    for number, pattern, span in rows:
        if fnmatch.fnmatch(path, pattern) and (span is None or span[0] <= line <= span[1]):
            used.add(number)
            return True
    return False


def read_info(path):
    """Per source file: {line: hits} and [(line, hits)] for branches."""
    lines = defaultdict(dict)
    branches = defaultdict(list)
    source = None
    for raw in Path(path).read_text().splitlines():
        if raw.startswith("SF:"):
            source = raw[3:]
        elif raw.startswith("DA:"):
            line, hits = raw[3:].split(",")[:2]
            lines[source][int(line)] = max(lines[source].get(int(line), 0), int(hits))
        elif raw.startswith("BRDA:"):
            line, _, name, hits = raw[5:].split(",")
            if name != BLOCK_RECORD:
                branches[source].append((int(line), 0 if hits == "-" else int(hits)))
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# COVER POINTS

def read_points(paths):
    """Hits per (point, bin) of the cover module, summed over the data files.

    A cover property is a point with one bin. A covergroup is a point named after its type, with
    the bins of its cross, or of its coverpoint where it has no cross.
    """
    hits = defaultdict(int)
    crossed = set()
    for path in paths:
        for raw in Path(path).read_text(errors="replace").splitlines():
            if not raw.startswith("C '"):
                continue
            body, _, count = raw[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
            if fields.get("f") != COVER_MODULE:
                continue
            if fields.get("t") == "user":
                hits[(fields["o"], "")] += int(count)
            elif fields.get("t") == "covergroup":
                group, item, name = fields["h"].split(".")[-3:]
                if "cross" in fields:
                    crossed.add(group)
                hits[(group, (item, name, "cross" in fields))] += int(count)
    points = defaultdict(dict)
    for (point, key), count in hits.items():
        if key == "":
            points[point][""] = count
            continue
        item, name, is_cross = key
        if point in crossed and not is_cross:
            continue
        points[point][name] = count
    return points


def read_plan_points():
    """Names in the first column of the test plan's cover point table."""
    if not TEST_PLAN.exists():
        sys.exit(f"coverage: {TEST_PLAN} is missing")
    lines = TEST_PLAN.read_text().splitlines()
    names, inside = [], False
    for index, line in enumerate(lines):
        underline = index + 1 < len(lines) and re.fullmatch(r"([-~=^])\1{3,}", lines[index + 1])
        if underline:
            inside = line.strip() == PLAN_SECTION
            continue
        match = re.match(r"\s*\* - ``([a-z0-9_]+)``", line)
        if inside and match:
            names.append(match.group(1))
    if not names:
        sys.exit(f"coverage: no cover point found in {TEST_PLAN}, section {PLAN_SECTION}")
    return names


def read_cover_exclusions():
    """Rows of 'POINT<tab>reason' or 'POINT.BIN<tab>reason'."""
    rows = {}
    if not COVER_EXCLUSIONS.exists():
        return rows
    for number, raw in enumerate(COVER_EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"{COVER_EXCLUSIONS}:{number}: expected 'POINT[.BIN]<tab>reason'")
        rows[fields[0]] = number
    return rows


def report_points(paths):
    """Prints every cover point with its hits and returns False on a point not met."""
    points = read_points(paths)
    plan = read_plan_points()
    rows = read_cover_exclusions()
    used = set()
    failed = False
    if not points:
        print(f"coverage: the data files hold no cover point of {COVER_MODULE}")
        return False
    for name in sorted(set(points) - set(plan)):
        print(f"coverage: cover point {name} is not in {TEST_PLAN}, section {PLAN_SECTION}")
        failed = True
    print(f"{'cover point':<30} {'hits':>9} {'bins':>7}")
    unmet = 0
    for name in plan:
        if name not in points:
            print(f"{name:<30} {'-':>9} {'-':>7}  not in the coverage data")
            failed = True
            continue
        bins = points[name]
        missed = sorted(label for label, count in bins.items() if count == 0)
        print(f"{name:<30} {sum(bins.values()):>9} {len(bins) - len(missed):>3}/{len(bins):<3}"
              + (f"  no hit: {' '.join(missed)}" if missed and missed != [""] else ""))
        for label in missed:
            key = f"{name}.{label}" if label else name
            if key in rows or name in rows:
                used.add(key if key in rows else name)
            else:
                unmet += 1
                failed = True
    for key, number in sorted(rows.items(), key=lambda item: item[1]):
        if key not in used:
            print(f"coverage: {COVER_EXCLUSIONS} line {number} ({key}) excludes no missed point")
            failed = True
    met = sum(1 for name in plan if name in points and all(points[name].values()))
    print(f"cover points: {met} of {len(plan)} met, {unmet} bins with no hit and no reason, "
          f"{len(used)} listed in {COVER_EXCLUSIONS}")
    return not failed


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of rtl/ and the cover points of the test plan, from Verilator data files.")
    parser.add_argument("data", nargs="+", help="coverage .dat files")
    parser.add_argument("--info", required=True, help="merged lcov file to write")
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    args = parser.parse_args()

    subprocess.run(["verilator_coverage", "--write-info", args.info, *args.data], check=True)
    lines, branches = read_info(args.info)
    rows = read_exclusions()
    used = set()
    sources = sorted(s for s in set(lines) | set(branches) if s.startswith("rtl/"))
    if not sources:
        sys.exit("coverage: no rtl/ source in the coverage data")

    totals = [0, 0, 0, 0]
    missed = []
    print(f"{'file':<34} {'lines':>13} {'branches':>13}")
    for source in sources:
        line_hit = line_all = branch_hit = branch_all = 0
        for line, hits in sorted(lines[source].items()):
            if excluded(rows, source, line, used):
                continue
            line_all += 1
            line_hit += hits > 0
            if not hits:
                missed.append(f"{source}:{line} line")
        for line, hits in branches[source]:
            if excluded(rows, source, line, used):
                continue
            branch_all += 1
            branch_hit += hits > 0
            if not hits:
                missed.append(f"{source}:{line} branch")
        if line_all or branch_all:
            print(f"{source:<34} {line_hit:>5}/{line_all:<5} {percent(line_hit, line_all):5.1f}%"
                  f" {branch_hit:>5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
        for index, value in enumerate((line_hit, line_all, branch_hit, branch_all)):
            totals[index] += value

    stale = [number for number, _, _ in rows if number not in used]
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"total lines {totals[0]}/{totals[1]} {line_percent:.1f}%, branches {totals[2]}/{totals[3]} "
          f"{branch_percent:.1f}%, target {TARGET_PERCENT:.0f}% each")
    if args.uncovered:
        Path(args.uncovered).write_text("\n".join(missed) + "\n")
    failed = not report_points(args.data)
    if stale:
        print(f"coverage: exclusions that match nothing: {EXCLUSIONS} lines {stale}")
        failed = True
    # A miss of the target is a known issue while the known-failing list names it with a reason
    known = KNOWN_NAME in read_known(KNOWN_LIST)
    below = line_percent < TARGET_PERCENT or branch_percent < TARGET_PERCENT
    if below and known:
        print(f"coverage: below target, listed in {KNOWN_LIST}")
    elif below:
        print("coverage: below target")
        failed = True
    elif known:
        print(f"coverage: target met, take '{KNOWN_NAME}' off {KNOWN_LIST}")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
