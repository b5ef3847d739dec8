#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, and run each on a copy of the tree."""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Each block keeps its own table, RTL folder, unit benches and top-level bench.
# BLOCK comes from the Makefile, as for every other target.
BLOCKS = {
    "cc": {"table": "dv/mutants", "work": "build/mutants", "rtl": "rtl", "glob": "cs_*.sv",
           "not_units": r"cs_pkg|cs_top(_\w+)?", "units": "dv/unit",
           "top": ["-f", "rtl/cs_sim.f", "-f", "dv/tb/tb.f", "--top", "tb_top"]},
    "bm": {"table": "dv/bm/mutants", "work": "build/bm/mutants", "rtl": "rtl/bm",
           "glob": "cs_bm_*.sv", "not_units": r"cs_bm_pkg|cs_bm_top(_\w+)?", "units": "dv/bm/unit",
           "top": ["-f", "rtl/bm/cs_bm_sim.f", "-f", "dv/bm/tb/tb.f", "--top", "tb_bm"]},
}
BLOCK = BLOCKS[os.environ.get("BLOCK") or "cc"]
TABLE = ROOT / BLOCK["table"] / "mutants.tsv"
EQUIV = ROOT / BLOCK["table"] / "equiv"
WORK = ROOT / BLOCK["work"]
RTL = ROOT / BLOCK["rtl"]
UNITS = ROOT / BLOCK["units"]
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test", "pool", "status", "note"]
HEADER = ("# Deliberate test bugs: each row is applied to a copy of the tree under "
          f"{BLOCK['work']}/, never to the RTL itself.")
NOT_UNITS = re.compile(BLOCK["not_units"])
TREE = ["Makefile", "tools", "scripts", "rtl", "dv", "lint"]
LOG_CAP = 64 << 20

DECLARATION = re.compile(
    r"^(input|output|inout|parameter|localparam|logic|wire|reg|bit|byte|int|integer|genvar|"
    r"typedef|import|export|module|endmodule|function|task|package|initial|final|always_ff|"
    r"always_comb|always_latch|for|generate|`)\b|^`")
USER_TYPE = re.compile(r"^(?!(assign|else|return|begin|end|default|unique|priority|case)\b)"
                       r"[A-Za-z_][\w:]*\s*(\[[^\]]*\]\s*)*\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,=]")
RESET = re.compile(r"(end\s+else\s+)?if\s*\(\s*!\s*rst_n?i?\s*\)")
CHECK = re.compile(r"\b(assert|assume|cover|property|sequence)\b"
                   r"|\$(error|fatal|warning|info|display)")
CONTROL = re.compile(r"\bif\s*\(|\bcase\b|\?|&&|\|\||!|==|(?<![<>\-])[<>]=?(?![<>])")
CONTROL_NAME = re.compile(r"valid|ready|(^|_)en(_|\b)|enable|state|credit|hold|held|sel|grant|"
                          r"req|ack|busy|full|empty|stall|push|pop|discard|flag|match|hit|bypass|"
                          r"pend|start|done|last|accept|active|open|wait")
FLAG = re.compile(r"(<=|=)\s*1'b[01]\s*;$")


# Mutation operators in their fixed order
def literal_plus_one(match):
    size, signed, base, digits = match.groups()
    radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
    value = int(digits.replace("_", ""), radix) + 1
    if size and value >= 2 ** int(size):
        value -= 2
    text = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[radix]
    return f"{size}'{signed}{base}{text}"


OPERATORS = [
    ("==/!=", r"(?<![=!<>])(==|!=)(?!=)", lambda m: "!=" if m.group() == "==" else "=="),
    ("</<=", r"(?<![<])<=?(?![<=])", lambda m: "<" if m.group() == "<=" else "<="),
    (">/>=", r"(?<![>\-=|])>=?(?![>=])", lambda m: ">" if m.group() == ">=" else ">="),
    ("+/-", r"(?<![+\-])[+\-](?![+\-:=>])", lambda m: "-" if m.group() == "+" else "+"),
    ("&&/||", r"&&|\|\|", lambda m: "||" if m.group() == "&&" else "&&"),
    ("&/|", r"(?<![&|])[&|](?![&|\-=])", lambda m: "|" if m.group() == "&" else "&"),
    ("^/|", r"(?<![~^])\^(?![~^])", lambda m: "|"),
    ("drop !", r"!(?!=)", lambda m: ""),
    ("1'b1/1'b0", r"\b1'b[01]\b", lambda m: "1'b0" if m.group() == "1'b1" else "1'b1"),
    ("constant +1", r"(?<![\w'])(\d*)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)\b", literal_plus_one),
    ("constant +1", r"(?<![\w'.$])\d+(?![\w'.])", lambda m: str(int(m.group()) + 1)),
    (">>/<<", r"(?<![<>])(>>|<<)(?![<>=])", lambda m: "<<" if m.group() == ">>" else ">>"),
    ("'0/'1", r"(?<![\w)])'[01](?!\w)", lambda m: "'1" if m.group() == "'0" else "'0"),
    ("drop ~", r"~(?![&|^])", lambda m: ""),
]


def mutable_mask(code):
    """Positions an operator may change: not a target, a range, a cast width or a string."""
    mask = [True] * len(code)
    depths = [0] * len(code)
    depth = 0
    opens = []
    target_end = None
    index = 0
    while index < len(code):
        char = code[index]
        depths[index] = depth
        if char == '"':
            close = code.find('"', index + 1)
            close = len(code) - 1 if close < 0 else close
            mask[index:close + 1] = [False] * (close + 1 - index)
            index = close + 1
            continue
        if char in "([{":
            opens.append((char, index))
            depth += char == "("
        elif char in ")]}" and opens:
            kind, start = opens.pop()
            depth -= kind == "("
            inside = code[start:index + 1]
            cast = char == ")" and code[index + 1:index + 2] == "'"
            if cast or (kind == "[" and ":" in inside):
                mask[start:index + 1] = [False] * (index + 1 - start)
        elif depth == 0 and target_end is None:
            two = code[index:index + 2]
            if two == "<=" or (char == "=" and code[index - 1:index] not in "=!<>"
                               and code[index + 1:index + 2] != "="):
                target_end = index + (2 if two == "<=" else 1)
        index += 1
    # The target is what stands at the outer level ahead of the assignment
    for index in range(target_end or 0):
        mask[index] = mask[index] and depths[index] > 0
    return mask


def mutations(code):
    """Every operator of the list that applies to the line, by name, with the new code."""
    mask = mutable_mask(code)
    found = {}
    for name, pattern, replace in OPERATORS:
        for match in re.finditer(pattern, code):
            if all(mask[match.start():match.end()]):
                found.setdefault(name, code[:match.start()] + replace(match) + code[match.end():])
                break
    condition = re.match(r"^((?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin)?$", code)
    if condition and condition.group(2).count("(") == condition.group(2).count(")"):
        head, test, tail = condition.groups()
        found["invert if"] = f"{head}(!({test})){tail or ''}"
    return found


def candidates(path):
    """Yield (line number, text, code) of every line that can take a mutant."""
    skipping = 0
    in_header = in_comment = in_check = in_typedef = in_value = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        code = re.sub(r"//.*", "", text).strip()
        if in_comment:
            if "*/" not in code:
                continue
            code, in_comment = code.split("*/", 1)[1].strip(), False
        code = re.sub(r"/\*.*?\*/", "", code).strip()
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0].strip(), True
        if re.match(r"`if(n)?def\b", code):
            skipping += 1
        elif code.startswith("`endif") and skipping:
            skipping -= 1
        if re.match(r"module\b", code):
            in_header = True
        if in_header:
            in_header = not re.search(r"\)\s*;", code)
            continue
        if in_typedef or code.startswith("typedef"):
            in_typedef = ";" not in code
            continue
        if in_check or CHECK.search(code):
            in_check = not code.endswith(";")
            continue
        declaration = DECLARATION.match(code) or USER_TYPE.match(code)
        if in_value or (declaration and "=" in code and not code.endswith("begin")):
            in_value = not code.endswith(";")
            continue
        if (skipping or not code or declaration or code.startswith(".")
                or re.search(r"begin\s*:", code) or RESET.match(code)):
            continue
        if mutations(code):
            yield number, text, code


def unit_of(path):
    """The unit testbench whose file list holds this file, the longest name matching first."""
    if not UNITS.is_dir():
        return None
    units = sorted((folder.name for folder in UNITS.iterdir() if folder.is_dir()),
                   key=len, reverse=True)
    for unit in units:
        file_list = UNITS / unit / f"{unit}.f"
        if path.stem.startswith(unit) and file_list.is_file() and \
                rel(path) in file_list.read_text().split():
            return unit
    return None


def rel(path):
    return str(path.relative_to(ROOT))


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def draw(args):
    rows = read_table()
    if rows and not args.add:
        sys.exit(f"{TABLE.relative_to(ROOT)} exists: later draws only add rows (--add)")
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {"control": [], "data": []}
    tests = {}
    for path in sorted(RTL.glob(BLOCK["glob"])):
        if NOT_UNITS.fullmatch(path.stem):
            continue
        unit = unit_of(path)
        if unit is None and args.top_test:
            # A unit without a bench of its own is caught at the top level
            unit = path.stem
            tests[unit] = args.top_test
        elif unit is None:
            sys.exit(f"no unit testbench lists {rel(path)}")
        for number, text, code in candidates(path):
            if (rel(path), text) in taken:
                continue
            mask = mutable_mask(code)
            source = "".join(char if keep else " " for char, keep in zip(code, mask))
            target = code[:mask.index(True)] if True in mask else code
            control = CONTROL.search(source) or re.match(r"(end\s+else\s+)?if\b", code) \
                or CONTROL_NAME.search(target) or FLAG.search(code)
            key = f"{rel(path)}:{number}"
            pools["control" if control else "data"].append((key, unit, number, text, code))

    drawn = []
    with tempfile.TemporaryDirectory() as scratch:
        for pool, entries in pools.items():
            listing = Path(scratch) / pool
            listing.write_text("".join(f"{key}\n" for key, *_ in entries))
            count = args.count // 2 if pool == "control" else args.count - args.count // 2
            # A bare repeated seed (yes S) skews shuf towards the head of the list, so the
            # seed keys a cipher stream instead.
            stream = f"openssl enc -aes-256-ctr -pass pass:{args.seed} -nosalt -pbkdf2 </dev/zero"
            command = f"shuf -n {count} --random-source=<({stream} 2>/dev/null) {listing}"
            picked = subprocess.run(["bash", "-c", command], check=True, capture_output=True,
                                    text=True).stdout.split()
            if len(picked) < count:
                sys.exit(f"the {pool} pool holds {len(entries)} lines, fewer than {count}")
            by_key = {entry[0]: entry for entry in entries}
            drawn += [(pool, by_key[key]) for key in picked]
            print(f"{pool} pool: {len(entries)} lines, {len(picked)} drawn")

    # The operator is the first that applies in a list rotated by a hash of the line
    start = max((int(row["id"][1:]) for row in rows), default=0)
    added = []
    for offset, (pool, (key, unit, number, text, code)) in enumerate(drawn, 1):
        found = mutations(code)
        names = list(dict.fromkeys([name for name, *_ in OPERATORS] + ["invert if"]))
        turn = int(hashlib.sha256(text.encode()).hexdigest(), 16) % len(names)
        name = next(name for name in names[turn:] + names[:turn] if name in found)
        new = text.replace(code, found[name], 1)
        status = "pending" if unit in args.pending else "active"
        added.append({"id": f"m{start + offset:02d}", "file": key.split(":")[0],
                      "line": str(number), "old": text, "new": new, "unit": unit,
                      "test": tests.get(unit, f"unit {unit} 1"), "pool": pool, "status": status,
                      "note": ""})

    # Rows already drawn stay as they are
    lines = [] if rows else [HEADER, "\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in added]
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "a") as table:
        table.write("".join(f"{line}\n" for line in lines))
    print(f"{len(drawn)} rows written to {TABLE.relative_to(ROOT)}")


def slang_errors(tree, test):
    """Compile errors of the test's sources, so a broken mutant is told from a kill.

    Errors that slang names with a warning flag (an index out of range, say) are left out,
    because the simulator builds such code and the test then judges it.
    """
    kind, name = test.split()[:2]
    files = (["-f", f"{BLOCK['units']}/{name}/{name}.f", "--top", f"tb_{name}"] if kind == "unit"
             else BLOCK["top"])
    result = subprocess.run(["slang", "-q"] + files, cwd=tree, capture_output=True, text=True,
                            timeout=300)
    return {line for line in (result.stdout + result.stderr).splitlines()
            if ": error:" in line and "[-W" not in line}


def copy_tree(source, tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for part in TREE:
        if (source / part).is_dir():
            shutil.copytree(source / part, tree / part,
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif (source / part).is_file():
            shutil.copy2(source / part, tree / part)


def run_test(tree, test, timeout, log):
    kind, name, seed = test.split()[:3]
    selector = f"UNIT={name}" if kind == "unit" else f"TEST={name}"
    command = ["make", "--no-print-directory", "-s", "test", selector, f"SEED={seed}",
               f"TIMEOUT={timeout}", "JOBS=1"]

    # A mutant can make a testbench print gigabytes of errors, and the runner reads the
    # whole log, so every file the run writes is capped and the simulator stops there.
    with open(log, "w") as out:
        subprocess.run(["bash", "-c", f'ulimit -f {LOG_CAP // 1024} && exec "$@"', "-"] + command,
                       cwd=tree, stdout=out, stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    where = f"see {log.relative_to(ROOT)}"
    if re.search(r"^1 passed, 0 failed$", text, re.M):
        return "passed", ""
    if re.search(r"\(time-out,", text):
        return "time-out", where
    if re.search(r"^build of .* failed", text, re.M):
        return "no build", where
    if re.search(r"^0 passed, 1 failed$", text, re.M):
        cut = any(path.stat().st_size >= LOG_CAP for path in (tree / "build/tests").rglob("*.log"))
        return "failed", f"log cut at {LOG_CAP >> 20} MiB" if cut else ""
    return "error", f"the runner gave no verdict, {where}"


def run_one(row, base, timeout, baseline):
    tree = WORK / row["id"]
    copy_tree(base, tree)

    # Apply the mutant to the copy
    if not mutate(row, tree):
        return "line gone", ""

    if slang_errors(tree, row["test"]) - baseline[row["test"]]:
        return "no build", "the compiler refuses the mutant"
    outcome, detail = run_test(tree, row["test"], timeout, tree / "mutant.log")
    return {"passed": "survived", "failed": "killed"}.get(outcome, outcome), detail


def run(args):
    rows = read_table()
    if not rows:
        sys.exit(f"{TABLE.relative_to(ROOT)} holds no rows")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"no such rows: {' '.join(sorted(missing))}")
    for tool in ("make", "slang"):
        if shutil.which(tool) is None:
            sys.exit(f"missing tool: {tool}")

    # Every mutant starts from one snapshot, and each test must pass there first
    base = WORK / "base"
    copy_tree(ROOT, base)
    active = [row for row in rows if row["status"] in ("active", "waived", "equivalent")]
    tests = sorted({row["test"] for row in active})
    with ThreadPoolExecutor(args.jobs) as pool:
        baseline = dict(zip(tests, pool.map(lambda test: slang_errors(base, test), tests)))
        clean = dict(zip(tests, pool.map(
            lambda test: run_test(base, test, args.timeout, base / f"{'_'.join(test.split())}.log"),
            tests)))
    for test, (outcome, detail) in clean.items():
        if outcome != "passed":
            print(f"FAIL  {test} without a mutant: {outcome}" + (f" ({detail})" if detail else ""))
    ready = [row for row in active if clean[row["test"]][0] == "passed"]
    with ThreadPoolExecutor(args.jobs) as pool:
        results = dict(zip([row["id"] for row in ready],
                           pool.map(lambda row: run_one(row, base, args.timeout, baseline), ready)))
    for row in active:
        results.setdefault(row["id"], ("error", "the test fails without the mutant"))

    passed = failed = 0
    for row in rows:
        label = f"{row['id']}  {row['file']}:{row['line']}  {row['test']}"
        if row["id"] not in results:
            print(f"SKIP  {label}  ({row['status']})")
            continue
        outcome, detail = results[row["id"]]
        excused = row["status"] in ("waived", "equivalent")
        if outcome == "killed" or excused and outcome == "survived":
            passed += 1
            word = "PASS"
        else:
            failed += 1
            word = "FAIL"
        if excused:
            detail = f"{row['status']}: {row['note']}"
        print(f"{word}  {label}  {outcome}" + (f" ({detail})" if detail else ""))
        if outcome == "survived" and not excused:
            print(f"      {row['old']}\n   -> {row['new']}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


def mutate(row, tree):
    """Write the row's file with the fault applied under tree; False if its line is gone."""
    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(source) or source[number - 1].strip() != row["old"]:
        return False
    source[number - 1] = source[number - 1].replace(row["old"], row["new"], 1)
    target = tree / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(source))
    return True


def equiv(args):
    """Prove each row marked equivalent equal to the RTL with eqy and its job file."""
    rows = [row for row in read_table() if row["status"] == "equivalent"]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("no rows marked equivalent")
    if shutil.which("eqy") is None:
        sys.exit("missing tool: eqy")
    passed = failed = 0
    for row in rows:
        job = EQUIV / f"{row['id']}.eqy"
        tree = WORK / f"{row['id']}-equiv"
        shutil.rmtree(tree, ignore_errors=True)
        if not job.is_file():
            outcome = f"no job file {job.relative_to(ROOT)}"
        elif not mutate(row, tree):
            outcome = "line gone"
        else:
            # The job reads the mutated file from build/mutants/ID-equiv, relative to the root
            with open(tree / "eqy.log", "w") as out:
                code = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(tree / "eqy"),
                                       str(job)], cwd=ROOT,
                                      stdout=out, stderr=subprocess.STDOUT).returncode
            outcome = "proved" if code == 0 else f"not proved (exit {code})"
        ok = outcome == "proved"
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'}  {row['id']}  {row['file']}:{row['line']}  {outcome}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, required=True)
    drawing.add_argument("--add", action="store_true")
    drawing.add_argument("--pending", nargs="*", default=[])
    drawing.add_argument("--top-test", help="suite line of the test for units without a bench")
    running = commands.add_parser("run")
    running.add_argument("--ids", nargs="*")
    running.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    running.add_argument("--timeout", type=int, default=300)
    proving = commands.add_parser("equiv")
    proving.add_argument("--ids", nargs="*")
    proving.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    if args.command == "equiv":
        return equiv(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
