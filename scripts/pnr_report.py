#!/usr/bin/env python3
"""Table of the layout's figures from the flow's reports and the checks' logs."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    return path.read_text(errors="replace")


def metric(metrics, path, key):
    if key not in metrics:
        raise Missing(f"no {key} in {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise Missing(f"{key} in {path} is not a number: {value!r}")
    return value


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Missing(f"{path} is not JSON: {error}") from error


def corner_timing(path):
    figures = {}
    nets = None
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(
            r"corner (\S+) setup_worst_ps (\S+) setup_total_ps (\S+) "
            r"hold_worst_ps (\S+) hold_total_ps (\S+)", line)
        if match:
            figures[match[1]] = [float(value) for value in match.groups()[1:]]
            continue
        match = re.fullmatch(r"nets_routed (\d+) nets_unrouted (\d+)", line)
        if match:
            nets = int(match[1]), int(match[2])
            continue
        raise Missing(f"unexpected line in {path}: {line}")
    for corner in CORNERS:
        if corner not in figures:
            raise Missing(f"no corner {corner} in {path}")
    if nets is None:
        raise Missing(f"no net count in {path}")
    return figures, nets


def exit_code(path):
    text = read_text(path).strip()
    if not text.isdigit():
        raise Missing(f"no exit code in {path}")
    return int(text)


def testbench_verdict(log):
    text = read_text(log)
    code = exit_code(log.with_name(log.name + ".rc"))
    passed = "TEST PASSED" in text and "TEST FAILED" not in text
    if code == 0 and not passed:
        raise Missing(f"no verdict in {log}")
    return code == 0 and passed


def equivalence(folder):
    code = exit_code(folder / "eq.rc")
    result = read_text(folder / "eq.result").strip()
    if not result.startswith("equivalence: "):
        raise Missing(f"unexpected line in {folder / 'eq.result'}: {result}")
    return code == 0, result.removeprefix("equivalence: ")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="the layout's build folder")
    parser.add_argument("--top", required=True)
    arguments = parser.parse_args()
    base = arguments.dir
    logs = base / "logs/asap7" / arguments.top / "base"
    reports = base / "reports/asap7" / arguments.top / "base"

    try:
        finish = read_metrics(logs / "6_report.json")
        route = read_metrics(logs / "5_2_route.json")
        cells = metric(finish, logs / "6_report.json", "finish__design__instance__count__stdcell")
        macros = metric(finish, logs / "6_report.json", "finish__design__instance__count__macros")
        area = metric(finish, logs / "6_report.json", "finish__design__instance__area")
        utilization = metric(finish, logs / "6_report.json", "finish__design__instance__utilization")
        drc = metric(route, logs / "5_2_route.json", "detailedroute__route__drc_errors")
        timing, (routed, unrouted) = corner_timing(reports / "corner_timing.rpt")
        eq_passed, eq_text = equivalence(base / "eq")
        gate_passed = testbench_verdict(base / "gate/test.log")
        reset_passed = testbench_verdict(base / "gate/reset_x.log")
    except Missing as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 1

    rows = [
        ("Standard cells", f"{cells:,}"),
        ("Macros", f"{macros:,}"),
        ("Area", f"{area:,.0f} um2"),
        ("Utilization", f"{100 * utilization:.1f} %"),
        ("Routed nets", f"{routed:,}"),
        ("Unrouted nets", f"{unrouted}"),
        ("Router DRC violations", f"{drc}"),
    ]
    for corner in CORNERS:
        setup_worst, setup_total, hold_worst, _ = timing[corner]
        rows += [
            (f"{corner} worst setup slack", f"{setup_worst:.1f} ps"),
            (f"{corner} total negative setup slack", f"{setup_total:.1f} ps"),
            (f"{corner} worst hold slack", f"{hold_worst:.1f} ps"),
        ]
    rows += [
        ("Routed netlist against RTL", eq_text),
        ("Top-level test on the netlist", "passed" if gate_passed else "FAILED"),
        ("Control outputs known from X", "passed" if reset_passed else "FAILED"),
    ]

    misses = []
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if drc:
        misses.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        setup_worst, _, hold_worst, _ = timing[corner]
        if setup_worst < 0:
            misses.append(f"setup slack {setup_worst:.1f} ps at {corner}")
        if hold_worst < 0:
            misses.append(f"hold slack {hold_worst:.1f} ps at {corner}")
    if not eq_passed:
        misses.append("equivalence not proved")
    if not gate_passed:
        misses.append("top-level test on the netlist failed")
    if not reset_passed:
        misses.append("control outputs unknown after reset")

    width = max(len(name) for name, _ in rows)
    print(f"Layout of {arguments.top}")
    for name, value in rows:
        print(f"  {name:<{width}}  {value}")
    if misses:
        print("MISSED: " + ", ".join(misses))
        return 1
    print("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
