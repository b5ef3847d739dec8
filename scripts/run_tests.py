#!/usr/bin/env python3
"""Run simulation entries in parallel and count passes and failures."""

import argparse
import itertools
import os
import queue
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

# A line ending in "known" is a listed known issue: its failure is reported but does not
# fail the run, and a pass fails it until the known-issues list is brought up to date.
ENTRY = re.compile(r"^(top|unit)\s+([A-Za-z_][A-Za-z0-9_]*)\s+([1-9][0-9]*)(?:\s+(x))?(?:\s+(known))?$")
VERDICT = re.compile(r"^\s*TEST (PASSED|FAILED)\s*$")
FINISH = re.compile(r"^- .*: Verilog \$finish$")


def parse(lines, origin):
    entries, errors = [], []
    for number, raw in enumerate(lines, 1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        match = ENTRY.match(text)
        if match:
            entries.append(match.groups())
        else:
            errors.append(f"{origin}:{number}: cannot parse '{raw.strip()}'")
    return entries, errors


def make_vars(kind, name):
    return ["KIND=top"] if kind == "top" else ["KIND=unit", f"UNIT={name}"]


def run(command, log, timeout):
    # Each command gets its own process group, so a time-out ends the whole tree.
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
    return code, time.monotonic() - start


def verdict(code, log):
    if code is None:
        return False, "time-out"
    # Verilator goes on with the finishing process, so a verdict printed after $finish does not count.
    found = []
    for line in Path(log).read_text(errors="replace").splitlines():
        if FINISH.match(line):
            break
        match = VERDICT.match(line)
        if match:
            found.append(match.group(1))
    if code != 0:
        return False, f"exit {code}"
    if not found:
        return False, "no TEST PASSED line"
    if "FAILED" in found or found[-1] != "PASSED":
        return False, "TEST FAILED"
    return True, "ok"


def tail(log, count=15):
    lines = Path(log).read_text(errors="replace").splitlines()
    return "\n".join("    " + line for line in lines[-count:])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite")
    parser.add_argument("--entry", action="append", default=[])
    parser.add_argument("--sim", required=True)
    parser.add_argument("--init", default="random")
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=900, help="seconds for each run")
    # A coverage build of the top-level bench takes over 15 minutes on two busy cores
    parser.add_argument("--build-timeout", type=float, default=3600, help="seconds for each build")
    args = parser.parse_args()

    entries, errors = parse(args.entry, "command line")
    if args.suite:
        if Path(args.suite).is_file():
            found, bad = parse(Path(args.suite).read_text().splitlines(), args.suite)
            entries += found
            errors += bad
        else:
            errors.append(f"{args.suite}: no such suite")
    for error in errors:
        print(f"FAIL  {error}", flush=True)

    logs = Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    common = ["make", "--no-print-directory", "-s", f"SIM={args.sim}"]
    jobs = max(1, args.jobs)

    # Each testbench is built once, and its runs are queued as soon as its build
    # is done. A bench's runs go ahead of the builds after it, and the top-level
    # bench, which builds longest and has the longest runs, goes first.
    benches = {}
    for entry in entries:
        kind, name = entry[0], entry[1]
        benches.setdefault((kind, name if kind == "unit" else "top"), []).append(entry)
    order = sorted(benches, key=lambda bench: (bench[0] != "top", bench[1]))
    rank = {bench: number for number, bench in enumerate(order)}

    tasks = queue.PriorityQueue()
    results = queue.Queue()
    serial = itertools.count()
    for bench in order:
        tasks.put(((rank[bench], 0), next(serial), ("build", bench)))

    def work():
        while True:
            _, _, task = tasks.get()
            if task is None:
                return
            if task[0] == "build":
                kind, name = task[1]
                log = logs / f"build_{name}.log"
                command = common + ["sim-build"] + make_vars(kind, name)
            else:
                kind, name, seed, init, known = task[1]
                log = logs / f"{kind}_{name}_{seed}{'_x' if init else ''}.log"
                command = common + ["sim-run", f"SEED={seed}", f"INIT={init or args.init}",
                                    f"PLUSARGS={args.plusargs}"] + make_vars(kind, name)
                if kind == "top":
                    command.append(f"TEST={name}")
            outcome = run(command, log, args.build_timeout if task[0] == "build" else args.timeout)
            # Queue the runs before taking the next task, so they go ahead of the next build
            if task[0] == "build" and outcome[0] == 0:
                for entry in benches[task[1]]:
                    tasks.put(((rank[task[1]], 1), next(serial), ("run", entry)))
            results.put((task, log) + outcome)

    workers = [threading.Thread(target=work, daemon=True) for _ in range(jobs)]
    for worker in workers:
        worker.start()

    passed = 0
    known_failures = 0
    failed = len(errors)
    waiting = len(benches)
    while waiting:
        task, log, code, seconds = results.get()
        waiting -= 1
        if task[0] == "build":
            bench = task[1]
            if code != 0:
                print(f"build of {bench[1]} failed ({'time-out' if code is None else f'exit {code}'}), see {log}")
                print(tail(log), flush=True)
                for kind, name, seed, init, known in benches[bench]:
                    label = f"{kind} {name} {seed}" + (" x" if init else "") + (" known" if known else "")
                    print(f"FAIL  {label}  (build failed)", flush=True)
                    failed += 1
                continue
            print(f"built {bench[1]}  ({seconds:.0f} s)", flush=True)
            waiting += len(benches[bench])
            continue
        kind, name, seed, init, known = task[1]
        label = f"{kind} {name} {seed}" + (" x" if init else "") + (" known" if known else "")
        ok, reason = verdict(code, log)
        if known and ok:
            failed += 1
            print(f"FAIL  {label}  (passes now: take it off the known issues)", flush=True)
        elif known:
            known_failures += 1
            print(f"KNOWN {label}  ({reason}, {seconds:.0f} s, see {log})", flush=True)
        elif ok:
            passed += 1
            print(f"PASS  {label}  ({seconds:.0f} s)", flush=True)
        else:
            failed += 1
            print(f"FAIL  {label}  ({reason}, {seconds:.0f} s, see {log})")
            print(tail(log), flush=True)
    for _ in workers:
        tasks.put(((len(order), 0), next(serial), None))
    for worker in workers:
        worker.join()

    if known_failures:
        print(f"{known_failures} known issues failed as listed in doc/known_issues.rst", flush=True)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
