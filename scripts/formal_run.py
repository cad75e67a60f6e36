#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import signal
import subprocess
import sys
import time
from pathlib import Path

from run_tests import read_known

FORMAL = Path("formal")
KNOWN_LIST = FORMAL / "known_undecided.list"


def read_tasks(sby):
    """Task names of an .sby file, or [None] when it has no [tasks] section."""
    tasks = []
    section = None
    for line in sby.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text.startswith("[") and text.endswith("]"):
            section = text[1:-1].strip()
            continue
        # As sby reads it: "a b: tags" names tasks a and b, "a tags" names task a only
        if section == "tasks" and text:
            names = text.split(":", 1)[0].split() if ":" in text else text.split()[:1]
            tasks.extend(name for name in names if name not in tasks)
    return tasks or [None]


def run_one(sby, task, out, limit):
    name = sby.stem if task is None else f"{sby.stem}_{task}"
    workdir = out / name
    command = ["sby", "-f", "-d", str(workdir), sby.name]
    if task is not None:
        command.append(task)
    log = out / f"{name}.log"
    start = time.monotonic()

    # Each proof runs in its own session, so the time limit can stop sby and its solvers together.
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=sby.parent, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            process.wait(timeout=limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            timed_out = True
    seconds = time.monotonic() - start

    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NO-STATUS"
    if timed_out:
        result = "TIMEOUT"
    elif process.returncode == 0 and status == "PASS":
        result = "PASS"
    else:
        result = status if status != "PASS" else f"RC{process.returncode}"
    return name, result, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per proof")
    parser.add_argument("--only", default="", help="comma-separated proof names (file_task)")
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    proofs = [(sby, task) for sby in sorted(FORMAL.glob("*/*.sby")) for task in read_tasks(sby)]
    if args.only:
        wanted = set(args.only.split(","))
        proofs = [p for p in proofs if (p[0].stem if p[1] is None else f"{p[0].stem}_{p[1]}")
                  in wanted]
    if not proofs:
        sys.exit("formal: no proof selected")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, sby, task, out, args.timeout) for sby, task in proofs]
        for future in concurrent.futures.as_completed(futures):
            name, result, seconds = future.result()
            print(f"{name:40s} {result:10s} {seconds:7.0f} s", flush=True)
            results.append((name, result, seconds))

    # SUMMARY
    lines = [f"{name}\t{result}\t{seconds:.0f}" for name, result, seconds in sorted(results)]
    known = read_known(KNOWN_LIST)
    failed = [name for name, result, _ in results if result != "PASS" and name not in known]
    known_failed = [f"{name} {result} ({known[name]})" for name, result, _ in sorted(results)
                    if result != "PASS" and name in known]
    known_passed = [name for name, result, _ in sorted(results) if result == "PASS" and name in known]
    passed = sum(1 for _, result, _ in results if result == "PASS")
    lines.append(f"formal: {passed} of {len(results)} proofs pass, {len(known_failed)} known"
                 f" undecided, {len(failed)} failed (limit {args.timeout} s each)")
    if known_failed:
        lines.append("known undecided: " + "; ".join(known_failed))
    if known_passed:
        lines.append("known undecided but passed (take it off the list): " + " ".join(known_passed))
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines[len(results):]))
    if failed:
        print("formal: failed: " + " ".join(sorted(failed)))
        sys.exit(1)


if __name__ == "__main__":
    main()
