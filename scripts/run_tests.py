#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import heapq
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass
from pathlib import Path

SIMS = ("verilator", "icarus")
TOP_LIST = "rtl/tul_sched.f"
UNIT_LIST = "rtl/tul_units.f"
TB_LIST = "dv/tb/tul_tb.f"
REGRESS_LIST = "dv/tests/regress.list"
KNOWN_LIST = "dv/tests/known_failing.list"
DURATIONS = "dv/tests/durations.tsv"
RESULTS = "results.tsv"
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh")

# A test passes when the simulator exits 0 and its log has a TEST PASSED line and no error line
PASS_LINE = re.compile(r"^\s*TEST PASSED\b")
# Verilator puts the time in brackets before its own messages
FAIL_LINE = re.compile(r"^\s*(\[[^\]]*\]\s*)?(ERROR|%Error|%Fatal|FATAL|VVP ERROR)")
# A result line ends with the run time, in brackets after the error of a failed run
SUMMARY_LINE = re.compile(r"^(PASS|FAIL)\s+(\S+)\s+(\S+) seed (\d+)\s+(?:([0-9.]+) s|.*\(([0-9.]+) s\))$")


@dataclass
class Test:
    name: str
    seed: int
    sim: str
    log_name: str = ""
    extra: tuple = ()
    key: str = ""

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


def bench_dir(out, sim, bench):
    return Path(out) / sim / ("tb" if bench == "top" else f"unit_{bench}")


def fingerprint(root, entries, cmd):
    """Hash of the build command, the tool version, every listed file and every source file of
    the include folders, so that an unchanged bench is not built again."""
    digest = hashlib.sha256(" ".join(word for index, word in enumerate(cmd)
                                     if word != "-j" and (index == 0 or cmd[index - 1] != "-j")).encode())
    version = subprocess.run([cmd[0], "--version" if cmd[0] == "verilator" else "-V"],
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    digest.update(version.stdout)
    paths = []
    for entry in entries:
        if entry.startswith("+incdir+"):
            folder = Path(root) / entry[len("+incdir+"):]
            paths += sorted(path for path in folder.iterdir() if path.suffix in SOURCE_SUFFIXES)
        elif not entry.startswith(("+", "-")):
            paths.append(Path(root) / entry)
    for path in paths:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def build(root, out, sim, bench, jobs):
    """Compiles one testbench and returns (ok, log path).

    Verilator always builds with line and user coverage, so that make test, make coverage and
    the mutant runs share one build (and the compiler cache).
    """
    top, lists = bench_files(bench)
    work = bench_dir(out, sim, bench)
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    stamp = work / "fingerprint"
    # Testbench lists may name RTL files again, so each entry is kept once
    entries = []
    for name in lists:
        if not (Path(root) / name).exists():
            log.write_text(f"file list {name} is missing\n")
            stamp.unlink(missing_ok=True)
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
        binary = work / top
        cmd = ["verilator", "-j", str(jobs), "--binary", "--timing", "--assert", "-DTUL_SVA",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
               "--top-module", top, "-Mdir", str(work.resolve()), "-o", top, "-f", str(files)]
        cmd[3:3] = ["--coverage-line", "--coverage-user"]
    else:
        binary = work / f"{top}.vvp"
        cmd = ["iverilog", "-g2012", "-s", top, "-o", str(binary.resolve()), "-c", str(files)]
    try:
        print_key = fingerprint(root, entries, cmd)
    except OSError as error:
        log.write_text(f"cannot read the sources: {error}\n")
        stamp.unlink(missing_ok=True)
        return False, log
    if binary.exists() and stamp.exists() and stamp.read_text() == print_key:
        return True, log
    stamp.unlink(missing_ok=True)
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.setdefault("OBJCACHE", "ccache")
        env.setdefault("CCACHE_DIR", str(Path("build/ccache").resolve()))
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        result = subprocess.run(cmd, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, env=env)
    if result.returncode != 0:
        return False, log
    stamp.write_text(print_key)
    return True, log


def run(root, out, test, timeout):
    """Runs one built test and returns (status, detail) with status PASS, FAIL or TIMEOUT."""
    top, _ = bench_files(test.bench)
    work = bench_dir(out, test.sim, test.bench).resolve()
    log = Path(out) / test.sim / test.log_name
    if test.sim == "verilator":
        data = log.with_suffix(".dat").resolve()
        data.unlink(missing_ok=True)
        cmd = [str(work / top), *test.plusargs, "+verilator+rand+reset+2",
               f"+verilator+seed+{test.seed}", f"+verilator+coverage+file+{data}"]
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
        return "FAIL", f"{errors[0][:120]} ({seconds:.1f} s)"
    if code != 0:
        return "FAIL", f"exit code {code} ({seconds:.1f} s)"
    if not any(PASS_LINE.match(line) for line in lines):
        return "FAIL", f"no TEST PASSED line ({seconds:.1f} s)"
    return "PASS", f"{seconds:.1f} s"


def read_durations(path=DURATIONS):
    """Seconds per (simulator, name, seed) from the last recorded regression."""
    durations = {}
    if not Path(path).exists():
        return durations
    for raw in Path(path).read_text().splitlines():
        fields = raw.split("#", 1)[0].split()
        if len(fields) == 4:
            durations[(fields[0], fields[1], int(fields[2]))] = float(fields[3])
    return durations


def record_durations(log_path, path=DURATIONS):
    """Merges the run times printed in a regression log into the durations file."""
    durations = read_durations(path)
    found = 0
    for line in Path(log_path).read_text(errors="replace").splitlines():
        match = SUMMARY_LINE.match(line.strip())
        if match:
            status, sim, name, seed, passed, failed = match.groups()
            durations[(sim, name, int(seed))] = float(passed or failed)
            found += 1
    if not found:
        sys.exit(f"{log_path}: no result line with a run time")
    lines = ["# Seconds per run on this machine's last regression, written by",
             "# scripts/run_tests.py --record-durations. The runner starts the longest runs first."]
    lines += [f"{sim}\t{name}\t{seed}\t{seconds:.1f}"
              for (sim, name, seed), seconds in sorted(durations.items())]
    Path(path).write_text("\n".join(lines) + "\n")
    print(f"{path}: {found} run times recorded")


def run_all(root, out, tests, jobs, timeout, reuse=None):
    """Builds every bench the tests need and runs its tests once it is built, the longest first.

    A test whose key is in reuse keeps that earlier result. A test with no recorded duration
    counts as the longest.
    """
    reuse = reuse or {}
    durations = read_durations()
    benches = sorted({(test.sim, test.bench) for test in tests if test.key not in reuse},
                     key=lambda bench: (bench[1] != "top", bench[0] != "verilator", bench))
    results = {index: reuse[test.key] for index, test in enumerate(tests) if test.key in reuse}
    ready = []
    lock = threading.Condition()
    pending_builds = [len(benches)]

    def on_built(future, bench):
        try:
            ok, log = future.result()
        except Exception as error:  # a build that crashes fails its tests, never hangs the run
            ok, log = False, f"the build stopped: {error}"
        with lock:
            for index, test in enumerate(tests):
                if (test.sim, test.bench) != bench or index in results:
                    continue
                if ok:
                    seconds = durations.get((test.sim, test.name, test.seed), float("inf"))
                    heapq.heappush(ready, (-seconds, index))
                else:
                    results[index] = ("BUILD-ERROR", f"see {log}")
            pending_builds[0] -= 1
            lock.notify_all()

    def worker():
        while True:
            with lock:
                while not ready and pending_builds[0] > 0:
                    lock.wait()
                if not ready:
                    return
                _, index = heapq.heappop(ready)
            result = run(root, out, tests[index], timeout)
            with lock:
                results[index] = result

    with concurrent.futures.ThreadPoolExecutor(max(1, len(benches))) as builder:
        for bench in benches:
            future = builder.submit(build, root, out, bench[0], bench[1], jobs)
            future.add_done_callback(lambda done, bench=bench: on_built(done, bench))
        runners = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
        for runner in runners:
            runner.start()
        for runner in runners:
            runner.join()
    return [results[index] for index in range(len(tests))]


def test_key(out, test):
    """Build fingerprint and arguments of a test, for reusing its result."""
    stamp = bench_dir(out, test.sim, test.bench) / "fingerprint"
    build_key = stamp.read_text() if stamp.exists() else ""
    return f"{build_key} {' '.join(test.plusargs)}"


def read_results(out, sim):
    rows = {}
    path = Path(out) / sim / RESULTS
    if path.exists():
        for raw in path.read_text().splitlines():
            fields = raw.split("\t")
            if len(fields) == 4:
                rows[fields[0]] = (fields[1], fields[2], fields[3])
    return rows


def write_results(out, tests, results):
    for sim in SIMS:
        rows = read_results(out, sim)
        for test, (status, detail) in zip(tests, results):
            if test.sim == sim:
                rows[test.log_name] = (test_key(out, test), status, detail)
        text = "".join(f"{name}\t{key}\t{status}\t{detail}\n"
                       for name, (key, status, detail) in sorted(rows.items()))
        (Path(out) / sim / RESULTS).write_text(text)


def reusable(out, tests):
    """Earlier results of the same build and arguments whose log and coverage data are kept."""
    reuse = {}
    rows = {sim: read_results(out, sim) for sim in SIMS}
    for test in tests:
        row = rows[test.sim].get(test.log_name)
        log = Path(out) / test.sim / test.log_name
        if row and row[0] == test.key and log.exists() and log.with_suffix(".dat").exists() \
                and row[1] in ("PASS", "FAIL"):
            reuse[test.key] = (row[1], f"{row[2]} (result of the last run)")
    return reuse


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
                        help="Verilator only, for make coverage: keep the results of make test that "
                             "match the current build and arguments, and run the rest")
    parser.add_argument("--record-durations", metavar="LOG",
                        help=f"write the run times printed in LOG into {DURATIONS} and stop")
    args = parser.parse_args()
    if args.record_durations:
        record_durations(args.record_durations)
        return 0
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
    reuse = {}
    if args.coverage:
        # Bring the builds up to date first, so that only results of the current build are kept
        benches = sorted({(test.sim, test.bench) for test in tests})
        with concurrent.futures.ThreadPoolExecutor(len(benches)) as builder:
            list(builder.map(lambda bench: build(".", out, bench[0], bench[1], args.jobs), benches))
        for test in tests:
            test.key = test_key(out, test)
        reuse = reusable(out, tests)
        current = {test.log_name for test in tests}
        for data in out.glob("verilator/*.dat"):
            if data.with_suffix(".log").name not in current:
                data.unlink()
        print(f"{len(reuse)} of {len(tests)} results kept from the last run of the same build")
    elif not args.test:
        for log in [*out.glob("*/*.log"), *out.glob("*/*.dat")]:
            log.unlink()

    results = run_all(".", out, tests, args.jobs, args.timeout, reuse)
    write_results(out, tests, results)

    passed = failed = 0
    known_failed, known_passed = [], []
    for test, (status, detail) in zip(tests, results):
        label = f"{test.name} seed {test.seed}"
        print(f"{status:<11} {test.sim:<9} {label:<40} {detail}")
        # A known-failing entry names a test, or one seed of it as name@seed.
        key = next((k for k in (f"{test.name}@{test.seed}", test.name) if k in known), None)
        if status == "PASS":
            passed += 1
            if key:
                known_passed.append(f"{test.sim} {label}")
        elif key:
            known_failed.append(f"{test.sim} {label} ({known[key]})")
        else:
            failed += 1
    if known_failed:
        print("known failing: " + "; ".join(known_failed))
    if known_passed:
        print("known failing but passed (take it off the list): " + "; ".join(known_passed))
    print(f"logs in {out}/<simulator>/")
    return finish(out, f"{passed} passed, {failed} failed", 1 if failed else 0, not args.coverage)


def finish(out, summary, code, keep=True):
    """Prints the closing line and keeps it for .ci/run to repeat at the end."""
    print(summary)
    if keep:
        out.mkdir(parents=True, exist_ok=True)
        (out / "summary.txt").write_text(summary + "\n")
    return code


if __name__ == "__main__":
    sys.exit(main())
