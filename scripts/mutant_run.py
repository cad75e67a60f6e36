#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402
from mutant_draw import UNITS, read_table  # noqa: E402

ENABLED = Path("mutants/units.enabled")
WAIVERS = Path("mutants/waivers.tsv")
OUT = Path("build/mutants").resolve()
SIM = "verilator"
MAX_WAIVERS = 2


def read_enabled():
    if not ENABLED.exists():
        return set()
    units = {line.split("#", 1)[0].strip() for line in ENABLED.read_text().splitlines()}
    units.discard("")
    unknown = units - set(UNITS)
    if unknown:
        sys.exit(f"{ENABLED}: unknown units {' '.join(sorted(unknown))}")
    return units


def read_waivers():
    waivers = {}
    if not WAIVERS.exists():
        return waivers
    for number, line in enumerate(WAIVERS.read_text().splitlines(), 1):
        fields = line.split("\t", 1)
        if not line.strip() or line.startswith("#") or (number == 1 and fields[0] == "id"):
            continue
        if len(fields) < 2 or not fields[1].strip():
            sys.exit(f"{WAIVERS}:{number}: expected 'ID<tab>reason'")
        waivers[fields[0].strip()] = fields[1].strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{WAIVERS}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def is_proof(row):
    return row["test"] == "equiv"


def test_for(row, seeds):
    """The row's test as 'NAME' or 'NAME SEED'; the seed defaults to its first in regress.list."""
    fields = row["test"].split()
    seed = int(fields[1]) if len(fields) > 1 else seeds.get(fields[0], 1)
    return run_tests.Test(fields[0], seed, SIM, "test.log")


def apply_row(row, root):
    """Copies rtl/ into root and applies the row there; returns an error text or None."""
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree("rtl", root / "rtl")
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        return f"'{row['old']}' is not on line {number}"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return None


def mutate(row, test, jobs, timeout):
    """Applies the row to a copy of rtl/, runs its test there and returns (status, detail)."""
    root = OUT / row["id"]
    error = apply_row(row, root)
    if error:
        return "LINE-GONE", error
    (root / "dv").symlink_to(Path("dv").resolve())

    if row["test"] == "equiv":
        try:
            result = subprocess.run(["bash", "mutants/equiv/run.sh", row["id"]], timeout=timeout,
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        except subprocess.TimeoutExpired:
            return "TIMEOUT", f"equivalence check not finished after {timeout} s"
        if result.returncode == 0:
            return "PROVED", "equal to the original (its proof in mutants/equiv)"
        return "SURVIVED", result.stdout.strip().splitlines()[-1]
    ok, log = run_tests.build(root, root / "build", SIM, test.bench, jobs)
    if not ok:
        return "BUILD-ERROR", f"see {log}"
    status, detail = run_tests.run(root, root / "build", test, timeout)
    return {"PASS": "SURVIVED", "FAIL": "KILLED"}.get(status, status), detail


def main():
    parser = argparse.ArgumentParser(
        description="Run the mutant rows of the enabled units against their tests.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per test")
    parser.add_argument("--only", default="", help="comma-separated row ids to run")
    parser.add_argument("--out", default="", help="work folder instead of build/mutants")
    parser.add_argument("--apply", default="", metavar="ID",
                        help="only copy rtl/ into the --out folder with row ID applied")
    args = parser.parse_args()
    global OUT
    if args.out:
        OUT = Path(args.out).resolve()

    rows = read_table()
    if args.apply:
        matching = [row for row in rows if row["id"] == args.apply]
        if len(matching) != 1 or not args.out:
            sys.exit(f"--apply needs --out and one row {args.apply} in the table")
        error = apply_row(matching[0], OUT)
        if error:
            sys.exit(f"{args.apply}: {error}")
        return 0
    enabled = read_enabled()
    waivers = read_waivers()
    unknown = set(waivers) - {row["id"] for row in rows}
    if unknown:
        sys.exit(f"{WAIVERS}: no such rows {' '.join(sorted(unknown))}")
    selected = [row for row in rows if row["unit"] in enabled and row["status"] == "active"]
    if args.only:
        only = set(args.only.split(","))
        selected = [row for row in selected if row["id"] in only]
    print(f"mutants: {len(rows)} rows, units enabled: {' '.join(sorted(enabled)) or 'none'}, "
          f"{len(selected)} rows to run")
    if not selected:
        return 0

    seeds = {}
    if Path(run_tests.REGRESS_LIST).exists():
        for test in reversed(run_tests.read_regress(run_tests.REGRESS_LIST)):
            seeds[test.name] = test.seed
    results = {row["id"]: ("NO-TEST", "fill in the test column")
               for row in selected if row["test"] in ("", "TBD")}
    tests = {row["id"]: test_for(row, seeds) for row in selected
             if row["id"] not in results and not is_proof(row)}
    proofs = [row for row in selected if is_proof(row)]

    # A test that fails on the unmutated RTL would kill every mutant
    distinct = list({(test.name, test.seed): test for test in tests.values()}.values())
    baseline_tests = [run_tests.Test(test.name, test.seed, SIM) for test in distinct]
    run_tests.name_logs(baseline_tests)
    (OUT / "baseline" / SIM).mkdir(parents=True, exist_ok=True)
    baseline = {}
    if baseline_tests:
        baseline = {(test.name, test.seed): result for test, result in zip(
            baseline_tests, run_tests.run_all(".", OUT / "baseline", baseline_tests, args.jobs,
                                              args.timeout))}
    for row_id, test in list(tests.items()):
        status, detail = baseline[(test.name, test.seed)]
        if status != "PASS":
            results[row_id] = ("BASELINE", f"fails without the mutant: {status} {detail}")
            del tests[row_id]

    workers = max(1, min(args.jobs, len(tests) + len(proofs)))
    jobs = max(1, args.jobs // workers)
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        futures = {row["id"]: pool.submit(mutate, row, tests.get(row["id"]), jobs, args.timeout)
                   for row in selected if row["id"] in tests or row in proofs}
        results.update({row_id: future.result() for row_id, future in futures.items()})

    counts = {}
    failing = 0
    for row in selected:
        status, detail = results[row["id"]]
        waiver = waivers.get(row["id"])
        note = f" (waived: {waiver})" if waiver else ""
        if status == "KILLED" and waiver:
            note += " (killed now, so the waiver can go)"
        if status not in ("KILLED", "PROVED") and not (status == "SURVIVED" and waiver):
            failing += 1
        counts[status] = counts.get(status, 0) + 1
        print(f"{status:<11} {row['id']} {row['unit']:<12} {row['file']}:{row['line']:<5} "
              f"{row['test']:<24} {detail}{note}")
    summary = ", ".join(f"{count} {status.lower()}" for status, count in sorted(counts.items()))
    print(f"mutants: {summary}; {failing} not accepted")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
