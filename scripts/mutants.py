#!/usr/bin/env python3
import argparse
import concurrent.futures
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
TITLE = ("# Deliberate test bugs. scripts/mutants.py run applies each row to a copy of the "
         "repository, never to the product. An empty new text deletes the line.")
MAX_WAIVERS = 2

# FAULT OPERATORS
FILL = r"(?<![\w'])'[01](?!\w)"
OPERATORS = [
    ("equal", r"(?<![=!<>])==(?!=)", lambda m: "!="),
    ("not-equal", r"!=(?!=)", lambda m: "=="),
    ("logic-and", r"&&", lambda m: "||"),
    ("logic-or", r"\|\|", lambda m: "&&"),
    ("bit-and", r"(?<= )&(?= )", lambda m: "|"),
    ("bit-or", r"(?<= )\|(?= )", lambda m: "&"),
    ("plus", r"(?<= )\+(?= )", lambda m: "-"),
    ("minus", r"(?<= )-(?= )", lambda m: "+"),
    ("bit-constant", r"\b1'b[01]\b", lambda m: "1'b1" if m.group() == "1'b0" else "1'b0"),
    ("fill-constant", FILL, lambda m: "'1" if m.group() == "'0" else "'0"),
    ("compare", r"(?<= )(<|>|>=)(?= )", lambda m: {"<": "<=", ">": ">=", ">=": ">"}[m.group()]),
]

CONTROL = re.compile(r"\b(if|case|unique|priority)\b|state|valid|ready|rst|count|busy|done|start|"
                     r"stall|grant|req|ack|full|empty|ptr|credit|last|abort|kill|err|\ben_|_en\b|\ben\b")
SKIP = re.compile(r"^\s*(//|`|input\b|output\b|inout\b|parameter\b|localparam\b|typedef\b|import\b|"
                  r"module\b|endmodule\b|package\b|function\b|task\b|logic\b|wire\b|bit\b|int\b|"
                  r"genvar\b|for\b|assert\b|assume\b|cover\b)")
IF_LINE = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")
ASSIGNMENT = re.compile(r"^[\w.\[\]:]+\s*<=\s*[^;]+;$")


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def faults(code, in_reset):
    """Every one-line fault that the operator list gives for one line of code."""
    found = []
    if in_reset and ASSIGNMENT.match(code):
        found.append(("drop-reset", ""))
    match = IF_LINE.match(code)
    if match and balanced(match.group(2)):
        found.append(("invert", f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"))
    for name, pattern, replace in OPERATORS:
        for hit in re.finditer(pattern, code):
            found.append((name, code[:hit.start()] + replace(hit) + code[hit.end():]))
    return found


def candidates(path):
    lines = (ROOT / path).read_text().splitlines()
    guards = []
    in_reset = False
    for number, text in enumerate(lines, start=1):
        code, _, comment = text.partition("//")
        code = code.strip()
        directive = re.match(r"`(ifn?def|else|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                guards.append(word == "ifndef" and name == "SYNTHESIS")
            elif word == "else" and guards:
                guards[-1] = False
            elif word == "endif" and guards:
                guards.pop()
            continue
        if RESET_IF.search(code):
            in_reset = True
            continue
        if re.search(r"\belse\b", code):
            in_reset = False
        if not code or any(guards) or SKIP.match(code) or "\t" in text:
            continue
        tail = f" //{comment}" if comment else ""
        found = [(name, new + tail if new else "") for name, new in faults(code, in_reset)]
        if found:
            kind = "control" if CONTROL.search(code) or found[0][0] == "drop-reset" else "data"
            yield path, number, text.strip(), kind, found


# TABLE
def read_table():
    if not TABLE.exists():
        sys.exit(f"mutants: {TABLE.relative_to(ROOT)} is missing")
    rows = []
    for number, text in enumerate(TABLE.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: line {number} of the table has {len(fields)} fields, not {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_rows(rows):
    new_table = not TABLE.exists()
    TABLE.parent.mkdir(exist_ok=True)
    with TABLE.open("a") as out:
        if new_table:
            out.write(TITLE + "\n" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(args):
    rows = read_table() if TABLE.exists() else []
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [c for path in args.files for c in candidates(path) if (c[0], c[1]) not in taken]
    rng = random.Random(args.seed)
    control = [c for c in pool if c[3] == "control"]
    data = [c for c in pool if c[3] == "data"]
    want_control = min((args.count + 1) // 2, len(control))
    want_data = min(args.count - want_control, len(data))
    want_control = min(args.count - want_data, len(control))
    if want_control + want_data < args.count:
        print(f"mutants: only {want_control + want_data} lines can take a fault", file=sys.stderr)
    picked = rng.sample(control, want_control) + rng.sample(data, want_data)

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    new_rows = []
    for offset, (path, number, code, kind, found) in enumerate(picked):
        operator, new = rng.choice(found)
        new_rows.append({"id": f"m{next_id + offset:03d}", "file": path, "line": number, "kind": kind,
                         "old": code, "new": new, "test": args.test, "waiver": ""})
        print(f"m{next_id + offset:03d} {kind:7} {operator:13} {path}:{number}")
    write_rows(new_rows)
    print(f"mutants: {len(new_rows)} rows added to {TABLE.relative_to(ROOT)} "
          f"({want_control} control, {want_data} data, seed {args.seed})")


# RUN
def copy_repository(folder):
    if folder.exists():
        shutil.rmtree(folder)
    listed = subprocess.run(["git", "ls-files", "-co", "--exclude-standard", "-z"], cwd=ROOT,
                            check=True, capture_output=True, text=True).stdout.split("\0")
    for name in filter(None, listed):
        source = ROOT / name
        if source.is_file():
            (folder / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, folder / name)


def run_test(folder, test, args):
    with (folder / "run.log").open("w") as log:
        try:
            subprocess.run(["make", "--no-print-directory", "test", f"TESTS={test}", "SEED=1",
                            f"SIMS={args.sim}", f"TEST_TIMEOUT={args.timeout}"],
                           cwd=folder, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout + 120)
        except subprocess.TimeoutExpired:
            return "TIMEOUT"
    result = folder / "build" / "test" / args.sim / test / "1.result"
    return result.read_text().strip() if result.exists() else "NO-RESULT"


def run_mutant(row, args):
    folder = WORK / row["id"]
    copy_repository(folder)
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it. A text that now stands on exactly one line is taken there.
        moved = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(moved) != 1:
            return "STALE"
        number = moved[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = (indent + row["new"]).rstrip() + "\n"
    target.write_text("".join(lines))
    return run_test(folder, row["test"], args)


def run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    waived = [row for row in read_table() if row["waiver"]]
    if not rows:
        print("mutants: the table has no rows yet")
        return 0
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1

    # Each test must pass on the unchanged copy first, or its failures say nothing.
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        tests = sorted({row["test"] for row in rows})
        baseline = dict(zip(tests, pool.map(
            lambda test: run_test(copy_and_return(WORK / f"base-{test}"), test, args), tests)))
        results = list(pool.map(lambda row: run_mutant(row, args), rows))

    counts = {}
    failed = 0
    for row, result in zip(rows, results):
        if baseline[row["test"]] != "PASS":
            verdict = f"NO-BASELINE ({row['test']} gives {baseline[row['test']]} unchanged)"
        elif result == "FAIL":
            verdict = "KILLED"
        elif result == "PASS":
            verdict = "WAIVED" if row["waiver"] else "SURVIVED"
        else:
            verdict = {"BUILD": "BUILD-ERROR", "STALE": "LINE-GONE"}.get(result, result)
        counts[verdict.split()[0]] = counts.get(verdict.split()[0], 0) + 1
        failed += verdict not in ("KILLED", "WAIVED")
        print(f"{row['id']} {verdict:12} {row['file']}:{row['line']} {row['test']}")
    detail = ", ".join(f"{count} {name.lower()}" for name, count in sorted(counts.items()))
    print(f"mutants: {detail} of {len(rows)}")
    return 1 if failed else 0


def copy_and_return(folder):
    copy_repository(folder)
    return folder


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--sim", required=True)
    run_parser.add_argument("--timeout", type=int, default=300)
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
