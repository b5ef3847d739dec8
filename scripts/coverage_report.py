#!/usr/bin/env python3
"""Line, branch and cover-point figures of the merged Verilator coverage data."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
ENTRY = re.compile(r"^(top|unit)\s+([A-Za-z_][A-Za-z0-9_]*)\s+([1-9][0-9]*)"
                   r"(?:\s+(full|layout|small))?(?:\s+(sva))?(?:\s+(x))?(?:\s+(known))?$")
LABEL = re.compile(r"\b([A-Za-z_]\w*)\s*:\s*cover\s+property\b")
EXCLUSION = re.compile(r'^(\S+)\s+(?:"([^"]+)"(?:\s+\[(\w+)\])?|(`ifndef SYNTHESIS))\s+(\S.*)$')

# Verilator's names for the arms of if, case and ?:. An if-else-if chain
# records its first arm as a line point named elsif, and case items are line
# points too, so both are counted as branches here.
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
KINDS = {"line", "branch", "user"}


class Failure(Exception):
    pass


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ValueError(part)
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_data(path):
    """Points keyed by place, with counts summed over instances."""
    try:
        text = Path(path).read_text(errors="replace").splitlines()
    except OSError as error:
        raise Failure(f"cannot read {path}: {error}")
    if not text or text[0] != HEADER:
        raise Failure(f"{path}: not Verilator coverage data (first line '{text[0] if text else ''}')")
    points = {}
    for number, line in enumerate(text[1:], 2):
        if not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            raise Failure(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = {}
        for part in match.group(1).split("\x01"):
            if part:
                key, separator, value = part.partition("\x02")
                if not separator:
                    raise Failure(f"{path}:{number}: field without a value '{part[:40]}'")
                fields[key] = value
        missing = [key for key in ("f", "l", "t", "o") if key not in fields]
        if missing or not fields["l"].isdigit():
            raise Failure(f"{path}:{number}: point without {', '.join(missing) or 'a line number'}")
        if fields["t"] not in KINDS:
            raise Failure(f"{path}:{number}: unknown point type '{fields['t']}'")
        try:
            covered = parse_lines(fields.get("S", ""))
        except ValueError:
            raise Failure(f"{path}:{number}: cannot parse the line list '{fields.get('S')}'")
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
        point = points.setdefault(key, {"count": 0, "lines": set()})
        point["count"] += int(match.group(2))
        point["lines"] |= covered
    return points


def read_file_list(path, seen=None):
    seen = set() if seen is None else seen
    if not Path(path).is_file():
        raise Failure(f"missing file list {path}")
    files = []
    for raw in Path(path).read_text().splitlines():
        text = re.sub(r"\s*(//|#).*", "", raw).strip()
        if not text or text.startswith("+"):
            continue
        if text.startswith("-f "):
            nested = text[3:].strip()
            if nested not in seen:
                seen.add(nested)
                files += read_file_list(nested, seen)
        elif text.endswith((".sv", ".svh", ".v")):
            if not Path(text).is_file():
                raise Failure(f"{path}: missing source {text}")
            files.append(text)
        else:
            raise Failure(f"{path}: cannot parse '{raw.strip()}'")
    return files


def source_lines(cache, name):
    if name not in cache:
        if not Path(name).is_file():
            raise Failure(f"coverage data names {name}, which does not exist")
        cache[name] = Path(name).read_text(errors="replace").splitlines()
    return cache[name]


def synthesis_off_regions(lines):
    regions, stack = [], []
    for number, text in enumerate(lines, 1):
        word = text.strip().split(maxsplit=1)
        if not word:
            continue
        if word[0] in ("`ifdef", "`ifndef"):
            stack.append((number, text.strip() == "`ifndef SYNTHESIS"))
        elif word[0] == "`endif" and stack:
            start, wanted = stack.pop()
            if wanted:
                regions.append((start, number))
    return regions


def read_exclusions(path, rtl_files, points, sources):
    """Each exclusion with the set of point keys it removes and lines it removes."""
    if not Path(path).is_file():
        raise Failure(f"missing exclusion list {path}")
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        match = EXCLUSION.match(raw.strip())
        if not match:
            raise Failure(f"{path}:{number}: cannot parse (want FILE \"text\" [arm] REASON "
                          "or FILE `ifndef SYNTHESIS REASON)")
        pattern, anchor, arm, region, reason = match.groups()
        if len(reason.split()) < 3:
            raise Failure(f"{path}:{number}: the reason is too short")
        files = [name for name in rtl_files if fnmatch.fnmatch(name, pattern)]
        if not files:
            raise Failure(f"{path}:{number}: {pattern} names no RTL file")
        if anchor and len(files) > 1:
            raise Failure(f"{path}:{number}: a line exclusion names exactly one file")
        removed, region_lines = set(), defaultdict(set)
        for name in files:
            lines = source_lines(sources, name)
            if region:
                found = synthesis_off_regions(lines)
                if not found and not any(ch in pattern for ch in "*?["):
                    raise Failure(f"{path}:{number}: {name} has no `ifndef SYNTHESIS block")
                for first, last in found:
                    region_lines[name].update(range(first, last + 1))
                removed |= {key for key in points if key[0] == name and key[1] in region_lines[name]}
                continue
            hits = [index for index, text in enumerate(lines, 1) if anchor in text]
            if len(hits) != 1:
                raise Failure(f"{path}:{number}: \"{anchor}\" is on {len(hits)} lines of {name}, "
                              "it must be on exactly one")
            if arm and arm not in ARMS | {"block"}:
                raise Failure(f"{path}:{number}: unknown arm [{arm}]")
            found = {key for key in points if key[0] == name and key[1] == hits[0]
                     and key[3] != "user" and (arm is None or key[4] == arm)}
            if not found and arm:
                found = {key for key in points if key[0] == name and key[4] == arm
                         and hits[0] in points[key]["lines"]}
            if not found:
                raise Failure(f"{path}:{number}: \"{anchor}\" {f'[{arm}] ' if arm else ''}"
                              f"removes no coverage point of {name}:{hits[0]}")
            removed |= found
        place = f"{pattern}:{hits[0]}" if anchor else f"{pattern} `ifndef SYNTHESIS"
        exclusions.append({"place": place + (f" [{arm}]" if arm else ""), "points": removed,
                           "regions": region_lines, "reason": reason})
    return exclusions


def tally(points, rtl_files, excluded, regions):
    """Per file: line -> hit, and branch key -> hit."""
    lines = {name: {} for name in rtl_files}
    branches = {name: {} for name in rtl_files}
    for key, point in points.items():
        name, _, _, kind, comment = key
        if name not in lines or key in excluded:
            continue
        for number in point["lines"] - regions.get(name, set()):
            lines[name][number] = lines[name].get(number, False) or point["count"] > 0
        if kind == "branch" or comment in ARMS:
            branches[name][key] = point["count"] > 0
    return lines, branches


def ranges(numbers):
    numbers = sorted(numbers)
    spans, start = [], None
    for index, number in enumerate(numbers):
        if start is None:
            start = number
        if index + 1 == len(numbers) or numbers[index + 1] != number + 1:
            spans.append(f"{start}-{number}" if number != start else f"{number}")
            start = None
    return ", ".join(spans)


def percent(hit, total):
    return f"{hit:5d}/{total:<5d} {100.0 * hit / total:6.1f}%" if total else f"{'-':>19s}"


def suite_runs(suite, kinds, sizes):
    """Entries that count for coverage, and the notes on those left out.

    A known issue fails by definition, so its run would add nothing. Verilator
    has two states only, so an entry that starts from X repeats the entry of
    the same seed when the suite also has that one. Top-level entries run
    without the SVA twins, which the simulator runs, and at the sizes chosen
    only, since each size is a build of its own. A layout-size entry runs at
    the full size when only that is chosen, because its test passes at both.
    """
    if not Path(suite).is_file():
        raise Failure(f"missing suite {suite}")
    entries = []
    for number, raw in enumerate(Path(suite).read_text().splitlines(), 1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        match = ENTRY.match(text)
        if not match:
            raise Failure(f"{suite}:{number}: cannot parse '{raw.strip()}'")
        entries.append((text, match.groups()))
    plain = {groups[:3] for _, groups in entries if not groups[5]}
    runs, notes = [], []
    for kind in sorted({groups[0] for _, groups in entries} - kinds):
        count = sum(1 for _, groups in entries if groups[0] == kind)
        notes.append(f"{count} {kind} entries, not chosen")
    for text, (kind, name, seed, size, _, start_x, known) in entries:
        size = size or "full"
        if kind not in kinds:
            continue
        if known:
            notes.append(f"{text}: a listed known issue, not run")
            continue
        if start_x and (kind, name, seed) in plain:
            notes.append(f"{text}: the same run as without x in Verilator, not repeated")
            continue
        if kind == "top" and size == "layout" and size not in sizes and "full" in sizes:
            notes.append(f"{text}: run at the full size")
            size = "full"
        if kind == "top" and size not in sizes:
            notes.append(f"{text}: {size} size, not built here")
            continue
        line = " ".join(field for field in (kind, name, seed, size if kind == "top" else None,
                                             "x" if start_x else None) if field)
        runs.append((line, f"{kind}_{name}_{seed}{'_x' if start_x else ''}.dat"))
    return runs, notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", required=True)
    parser.add_argument("--write-suite", help="write the entries to run for coverage, then stop")
    parser.add_argument("--data", help="merged coverage data")
    parser.add_argument("--runs", help="folder of the per-run data")
    parser.add_argument("--rtl", help="file list of the design")
    parser.add_argument("--exclusions")
    parser.add_argument("--cover-points")
    parser.add_argument("--min", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--kinds", default="top unit", help="suite entries to run: top, unit or both")
    parser.add_argument("--sizes", default="full layout small", help="sizes of the top-level runs")
    args = parser.parse_args()
    kinds = set(args.kinds.split())
    sizes = set(args.sizes.split())
    if not sizes or not sizes <= {"full", "layout", "small"}:
        parser.error(f"--sizes takes full, layout and small, not '{args.sizes}'")
    if not kinds or not kinds <= {"top", "unit"}:
        parser.error(f"--kinds takes top and unit, not '{args.kinds}'")

    if args.write_suite:
        try:
            runs, _ = suite_runs(args.suite, kinds, sizes)
        except Failure as failure:
            print(f"ERROR: {failure}")
            return 1
        Path(args.write_suite).write_text("".join(f"{text}\n" for text, _ in runs))
        return 0
    for option in ("data", "runs", "rtl", "exclusions", "cover_points"):
        if getattr(args, option) is None:
            parser.error(f"--{option.replace('_', '-')} is needed for the report")

    problems = []
    try:
        rtl_files = read_file_list(args.rtl)
        rtl_dirs = {str(Path(name).parent) for name in rtl_files}
        runs, notes = suite_runs(args.suite, kinds, sizes)
        missing = [text for text, data in runs if not (Path(args.runs) / data).is_file()]
        points = read_data(args.data)
        sources = {}

        # Included RTL headers carry points too
        for key in points:
            if str(Path(key[0]).parent) in rtl_dirs and key[0] not in rtl_files:
                rtl_files.append(key[0])
        rtl_files.sort()
        for key, point in points.items():
            if key[0] in rtl_files:
                length = len(source_lines(sources, key[0]))
                if key[1] > length or any(number > length for number in point["lines"]):
                    raise Failure(f"coverage data does not match {key[0]} (line {key[1]} of {length})")

        # A source edited after the runs no longer matches their line numbers
        run_times = [data.stat().st_mtime for data in Path(args.runs).glob("*.dat")]
        if run_times:
            for name in rtl_files:
                if Path(name).stat().st_mtime > min(run_times):
                    raise Failure(f"{name} changed after the coverage runs, run them again")

        exclusions = read_exclusions(args.exclusions, rtl_files, points, sources)
        labels = LABEL.findall(Path(args.cover_points).read_text()) \
            if Path(args.cover_points).is_file() else None
        if labels is None:
            raise Failure(f"missing cover point file {args.cover_points}")
    except Failure as failure:
        print(f"ERROR: {failure}")
        return 1

    excluded = set().union(*(entry["points"] for entry in exclusions)) if exclusions else set()
    regions = defaultdict(set)
    for entry in exclusions:
        for name, numbers in entry["regions"].items():
            regions[name] |= numbers
    all_lines, all_branches = tally(points, rtl_files, set(), {})
    lines, branches = tally(points, rtl_files, excluded, regions)

    # Per file and total
    print(f"RTL coverage of {len(runs)} suite runs in Verilator\n")
    print(f"{'File':28s} {'Lines':>19s}   {'Branches':>19s}")
    totals = [0, 0, 0, 0]
    for name in rtl_files:
        line_hit = sum(lines[name].values())
        branch_hit = sum(branches[name].values())
        if not lines[name] and not branches[name]:
            note = "excluded" if all_lines[name] else "no coverage points, not in the simulated design"
            print(f"{name:28s} {note}")
            continue
        print(f"{name:28s} {percent(line_hit, len(lines[name]))}   "
              f"{percent(branch_hit, len(branches[name]))}")
        totals = [totals[0] + line_hit, totals[1] + len(lines[name]),
                  totals[2] + branch_hit, totals[3] + len(branches[name])]
    if not totals[1] or not totals[3]:
        print("ERROR: the data holds no RTL line or branch points")
        return 1
    print(f"{'Total':28s} {percent(totals[0], totals[1])}   {percent(totals[2], totals[3])}")

    # Exclusions
    removed_lines = sum(len(all_lines[name]) - len(lines[name]) for name in rtl_files)
    removed_branches = sum(len(all_branches[name]) - len(branches[name]) for name in rtl_files)
    print(f"\nExcluded: {removed_lines} lines and {removed_branches} branches "
          f"by {len(exclusions)} entries of {args.exclusions}")
    for entry in exclusions:
        arms = sum(1 for key in entry["points"] if key[3] == "branch" or key[4] in ARMS)
        blocks = len(entry["points"]) - arms
        print(f"  {entry['place']:44s} {arms:3d} branches, {blocks:3d} line blocks")

    # Cover points
    user = defaultdict(int)
    measured = set()
    cover_file = os.path.normpath(args.cover_points)
    for key, point in points.items():
        if key[3] == "user" and os.path.normpath(key[0]) == cover_file:
            user[key[4]] += point["count"]
            measured.add(key[4])
    duplicates = sorted({label for label in labels if labels.count(label) > 1})
    if duplicates:
        problems.append(f"cover point labels used twice: {', '.join(duplicates)}")
    unmeasured = [label for label in labels if label not in measured]
    missed = [label for label in labels if label in measured and user[label] == 0]
    hit = len(labels) - len(unmeasured) - len(missed)
    print(f"\nCover points: {hit} of {len(labels)} hit")
    for label in labels:
        if label in measured:
            print(f"  {label:28s} {user[label]:>10d}")
        else:
            print(f"  {label:28s} {'not in the data':>10s}")
    if not labels:
        problems.append(f"no cover points found in {args.cover_points}")
    if unmeasured:
        problems.append(f"cover points missing from the data: {', '.join(unmeasured)}")
    if missed:
        problems.append(f"cover points never hit: {', '.join(missed)}")

    # What is left to cover, for the designers and the tests
    print("\nNot covered")
    for name in rtl_files:
        text = source_lines(sources, name) if lines[name] or branches[name] else []
        open_lines = [number for number, hit in lines[name].items() if not hit]
        open_arms = sorted(key for key, hit in branches[name].items() if not hit)
        if not open_lines and not open_arms:
            continue
        print(f"  {name}")
        if open_lines:
            print(f"    lines {ranges(open_lines)}")
        for key in open_arms:
            print(f"    {key[1]:5d} {key[4]:9s} {text[key[1] - 1].strip()[:72]}")

    # Verdict
    line_percent = 100.0 * totals[0] / totals[1]
    branch_percent = 100.0 * totals[2] / totals[3]
    if line_percent < args.min:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.min:g}%")
    if branch_percent < args.min:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.min:g}%")
    for run in missing:
        problems.append(f"no coverage data from {run}")
    if notes:
        print("\nLeft out of the suite")
        for note in notes:
            print(f"  {note}")
    print()
    for problem in problems:
        print(f"FAIL  {problem}")
    if problems:
        return 1
    print(f"coverage passed: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{hit} cover points hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
