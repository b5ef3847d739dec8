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

# A top-level line may name the size of the block (full, layout or small; full when
# left out, and pair for two blocks of the buffer manager that feed each other) and
# "sva" for a build with the SVA twins of the proofs. A line ending in
# "known" is a listed known issue: its failure is reported but does not fail the run,
# and a pass fails it until the known-issues list is brought up to date.
ENTRY = re.compile(r"^(top|unit)\s+([A-Za-z_][A-Za-z0-9_]*)\s+([1-9][0-9]*)"
                   r"(?:\s+(full|layout|small|pair))?(?:\s+(sva))?(?:\s+(x))?(?:\s+(known))?$")
SIZES = ("full", "layout", "small", "pair")
VERDICT = re.compile(r"^\s*TEST (PASSED|FAILED)\s*$")
FINISH = re.compile(r"^- .*: Verilog \$finish$")


def parse(lines, origin):
    entries, errors = [], []
    for number, raw in enumerate(lines, 1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        match = ENTRY.match(text)
        if not match:
            errors.append(f"{origin}:{number}: cannot parse '{raw.strip()}'")
        elif match.group(1) == "unit" and (match.group(4) or match.group(5)):
            errors.append(f"{origin}:{number}: a unit testbench has no size or SVA build")
        else:
            entries.append(match.groups())
    return entries, errors


def complete(entry, suite, size, sva):
    """Size and SVA build of an entry from the command line: as given, else as the suite lists the test."""
    kind, name, seed, entry_size, entry_sva, start_x, known = entry
    if kind != "top":
        return entry
    listed = [found for found in suite if found[:2] == (kind, name)]
    if size is None:
        size = entry_size or (listed[0][3] if listed else None) or "full"
    if sva is None:
        sva = bool(entry_sva) or (bool(listed[0][4]) if listed else False)
    return (kind, name, seed, size, "sva" if sva else None, start_x, known)


def bench_of(entry):
    kind, name, _, size, sva = entry[:5]
    if kind == "unit":
        return (kind, name)
    return (kind, f"top_{size or 'full'}{'_sva' if sva else ''}")


def make_vars(bench):
    kind, name = bench
    if kind == "unit":
        return ["KIND=unit", f"UNIT={name}"]
    _, size, *sva = name.split("_")
    return ["KIND=top", f"SIZE={size}", f"SVA={1 if sva else 0}"]


def label_of(entry):
    return " ".join(field for field in entry if field)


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
    parser.add_argument("--sizes-from", help="suite that gives the size and SVA build of an --entry")
    parser.add_argument("--size", choices=SIZES)
    parser.add_argument("--sva", choices=("0", "1"))
    # A coverage build of the top-level bench takes over 15 minutes on two busy cores
    parser.add_argument("--build-timeout", type=float, default=3600, help="seconds for each build")
    args = parser.parse_args()

    entries, errors = parse(args.entry, "command line")
    if args.sizes_from:
        listed, _ = parse(Path(args.sizes_from).read_text().splitlines(), args.sizes_from)
        sva = None if args.sva is None else args.sva == "1"
        entries = [complete(entry, listed, args.size, sva) for entry in entries]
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
    # is done, ahead of the builds still waiting. The top-level benches, which
    # build longest and have the longest runs, go first, in the order in which
    # the suite first names them, and runs keep the suite's order.
    benches = {}
    for entry in entries:
        benches.setdefault(bench_of(entry), []).append(entry)
    order = sorted(benches, key=lambda bench: bench[0] != "top")
    rank = {bench: number for number, bench in enumerate(order)}
    place = {id(entry): number for number, entry in enumerate(entries)}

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
                log = logs / f"build_{task[1][1]}.log"
                command = common + ["sim-build"] + make_vars(task[1])
            else:
                kind, name, seed, size, _, init, known = task[1]
                # The size is in the name, since a suite may run a test at two sizes on one seed
                log = logs / f"{kind}_{name}_{seed}{f'_{size}' if size else ''}{'_x' if init else ''}.log"
                command = common + ["sim-run", f"SEED={seed}", f"INIT={init or args.init}",
                                    f"PLUSARGS={args.plusargs}"] + make_vars(bench_of(task[1]))
                if kind == "top":
                    command.append(f"TEST={name}")
            outcome = run(command, log, args.build_timeout if task[0] == "build" else args.timeout)
            # Queue the runs before taking the next task, so they go ahead of the next build
            if task[0] == "build" and outcome[0] == 0:
                for entry in benches[task[1]]:
                    tasks.put(((0, 1), place[id(entry)], ("run", entry)))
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
                for entry in benches[bench]:
                    print(f"FAIL  {label_of(entry)}  (build failed)", flush=True)
                    failed += 1
                continue
            print(f"built {bench[1]}  ({seconds:.0f} s)", flush=True)
            waiting += len(benches[bench])
            continue
        known = task[1][-1]
        label = label_of(task[1])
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
