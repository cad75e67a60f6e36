#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

SIMS = ("verilator", "icarus")
TOP_LIST = "rtl/tul_sched.f"
UNIT_LIST = "rtl/tul_units.f"
TB_LIST = "dv/tb/tul_tb.f"
REGRESS_LIST = "dv/tests/regress.list"
KNOWN_LIST = "dv/tests/known_failing.list"

# A test passes when the simulator exits 0 and its log has a TEST PASSED line and no error line
PASS_LINE = re.compile(r"^\s*TEST PASSED\b")
# Verilator puts the time in brackets before its own messages
FAIL_LINE = re.compile(r"^\s*(\[[^\]]*\]\s*)?(ERROR|%Error|%Fatal|FATAL|VVP ERROR)")


@dataclass
class Test:
    name: str
    seed: int
    sim: str
    log_name: str = ""
    extra: tuple = ()

    @property
    def bench(self):
        """Build that runs this test: 'top' or the unit name."""
        if self.name.startswith("unit:"):
            return self.name[len("unit:"):].split("/")[0]
        return "top"

    @property
    def plusargs(self):
        args = [f"+seed={self.seed}", *self.extra]
        if self.bench == "top":
            args.append(f"+test={self.name}")
        elif "/" in self.name:
            args.append(f"+test={self.name.split('/', 1)[1]}")
        return args


# LISTS

def read_regress(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        fields = raw.split("#", 1)[0].replace(",", " ").split()
        if not fields:
            continue
        if len(fields) < 2 or not fields[1].isdigit() or int(fields[1]) < 1:
            sys.exit(f"{path}:{number}: expected 'NAME SEED [SIMULATORS] [+PLUSARGS]' with a positive seed")
        extra = tuple(field for field in fields[2:] if field.startswith("+"))
        sims = [field for field in fields[2:] if not field.startswith("+")] or list(SIMS)
        for sim in sims:
            if sim not in SIMS:
                sys.exit(f"{path}:{number}: unknown simulator '{sim}'")
            tests.append(Test(fields[0], int(fields[1]), sim, extra=extra))
    return tests


def read_known(path):
    known = {}
    if not Path(path).exists():
        return known
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: a known-failing test needs a reason")
        known[fields[0]] = fields[1]
    return known


def name_logs(tests):
    """Log files are <name>.log, with the seed added where a name repeats."""
    seeds = {}
    for test in tests:
        seeds.setdefault((test.sim, test.name), set()).add(test.seed)
    for test in tests:
        stem = test.name.replace(":", "_").replace("/", "_")
        if len(seeds[(test.sim, test.name)]) > 1:
            stem += f".{test.seed}"
        test.log_name = stem + ".log"


# BUILD AND RUN

def bench_files(bench):
    if bench == "top":
        return "tul_tb", [TOP_LIST, TB_LIST]
    return "tb", [UNIT_LIST, f"dv/unit/{bench}/tb.f"]


def build(root, out, sim, bench, jobs, coverage=False):
    """Compiles one testbench and returns (ok, log path)."""
    top, lists = bench_files(bench)
    work = Path(out) / sim / ("tb" if bench == "top" else f"unit_{bench}")
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    # Testbench lists may name RTL files again, so each entry is kept once
    entries = []
    for name in lists:
        if not (Path(root) / name).exists():
            log.write_text(f"file list {name} is missing\n")
            return False, log
        for line in (Path(root) / name).read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            if line and not line.startswith("#") and line not in entries:
                entries.append(line)
    files = (work / "files.f").resolve()
    text = "\n".join(entries) + "\n"
    if not files.exists() or files.read_text() != text:
        files.write_text(text)
    if sim == "verilator":
        cmd = ["verilator", "--binary", "--timing", "--assert", "-DTUL_SVA",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
               "-j", str(jobs), "--top-module", top, "-Mdir", str(work.resolve()), "-o", top,
               "-f", str(files)]
        if coverage:
            cmd[1:1] = ["--coverage-line", "--coverage-user"]
    else:
        cmd = ["iverilog", "-g2012", "-s", top, "-o", str((work / f"{top}.vvp").resolve()),
               "-c", str(files)]
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.setdefault("OBJCACHE", "ccache")
        env.setdefault("CCACHE_DIR", str(Path("build/ccache").resolve()))
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        result = subprocess.run(cmd, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, env=env)
    return result.returncode == 0, log


def run(root, out, test, timeout, coverage=False):
    """Runs one built test and returns (status, detail) with status PASS, FAIL or TIMEOUT."""
    top, _ = bench_files(test.bench)
    work = (Path(out) / test.sim / ("tb" if test.bench == "top" else f"unit_{test.bench}")).resolve()
    log = Path(out) / test.sim / test.log_name
    if test.sim == "verilator":
        cmd = [str(work / top), *test.plusargs, "+verilator+rand+reset+2",
               f"+verilator+seed+{test.seed}"]
        if coverage:
            data = (Path(out) / test.sim / test.log_name).with_suffix(".dat").resolve()
            cmd.append(f"+verilator+coverage+file+{data}")
    else:
        cmd = ["vvp", "-n", str(work / f"{top}.vvp"), *test.plusargs]
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", f"no end after {timeout} s"
    seconds = time.monotonic() - start
    lines = log.read_text(errors="replace").splitlines()
    errors = [line.strip() for line in lines if FAIL_LINE.match(line)]
    if errors:
        return "FAIL", errors[0][:120]
    if code != 0:
        return "FAIL", f"exit code {code}"
    if not any(PASS_LINE.match(line) for line in lines):
        return "FAIL", "no TEST PASSED line"
    return "PASS", f"{seconds:.1f} s"


def run_all(root, out, tests, jobs, timeout, coverage=False):
    """Builds every bench the tests need and runs each test as soon as its bench is built."""
    benches = sorted({(test.sim, test.bench) for test in tests})
    results = {}
    with concurrent.futures.ThreadPoolExecutor(len(benches)) as builder, \
            concurrent.futures.ThreadPoolExecutor(max(1, jobs)) as runner:
        builds = {builder.submit(build, root, out, sim, bench, jobs, coverage): (sim, bench)
                  for sim, bench in benches}
        for future in concurrent.futures.as_completed(builds):
            ok, log = future.result()
            for index, test in enumerate(tests):
                if (test.sim, test.bench) != builds[future]:
                    continue
                if ok:
                    results[index] = runner.submit(run, root, out, test, timeout, coverage)
                else:
                    results[index] = ("BUILD-ERROR", f"see {log}")
        return [result.result() if isinstance(result, concurrent.futures.Future) else result
                for _, result in sorted(results.items())]


# MAIN

def main():
    parser = argparse.ArgumentParser(description="Build the testbenches and run the regression list.")
    parser.add_argument("--test", help="run only this test (unit:NAME for a unit testbench)")
    parser.add_argument("--sim", choices=SIMS, help="run on this simulator only")
    parser.add_argument("--seed", type=int, help="seed for --test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per test")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only: build with line and user coverage, one .dat per test")
    args = parser.parse_args()
    if args.coverage:
        if args.sim == "icarus":
            sys.exit("--coverage runs on Verilator only")
        args.sim = "verilator"

    tests = read_regress(REGRESS_LIST) if Path(REGRESS_LIST).exists() else []
    if args.test:
        tests = [test for test in tests if test.name == args.test]
        if not tests:
            tests = [Test(args.test, 1, sim) for sim in SIMS]
        if args.seed is not None:
            tests = [Test(test.name, args.seed, test.sim) for test in tests]
            tests = list({(t.name, t.sim): t for t in tests}.values())
    if args.sim:
        tests = [test for test in tests if test.sim == args.sim]
    out = Path(args.out)
    if not tests:
        print(f"no tests to run: {REGRESS_LIST} is missing or lists none")
        return finish(out, "0 passed, 0 failed", 1)

    known = read_known(KNOWN_LIST)
    name_logs(tests)
    for sim in SIMS:
        (out / sim).mkdir(parents=True, exist_ok=True)
    if not args.test:
        for log in [*out.glob("*/*.log"), *out.glob("*/*.dat")]:
            log.unlink()

    results = run_all(".", out, tests, args.jobs, args.timeout, args.coverage)

    passed = failed = 0
    known_failed, known_passed = [], []
    for test, (status, detail) in zip(tests, results):
        label = f"{test.name} seed {test.seed}"
        print(f"{status:<11} {test.sim:<9} {label:<40} {detail}")
        if status == "PASS":
            passed += 1
            if test.name in known:
                known_passed.append(f"{test.sim} {label}")
        elif test.name in known:
            known_failed.append(f"{test.sim} {label} ({known[test.name]})")
        else:
            failed += 1
    if known_failed:
        print("known failing: " + "; ".join(known_failed))
    if known_passed:
        print("known failing but passed (take it off the list): " + "; ".join(known_passed))
    print(f"logs in {out}/<simulator>/")
    return finish(out, f"{passed} passed, {failed} failed", 1 if failed else 0)


def finish(out, summary, code):
    """Prints the closing line and keeps it for .ci/run to repeat at the end."""
    print(summary)
    out.mkdir(parents=True, exist_ok=True)
    (out / "summary.txt").write_text(summary + "\n")
    return code


if __name__ == "__main__":
    sys.exit(main())
