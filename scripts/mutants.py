#!/usr/bin/env python3
import argparse
import os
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


def changed_lines(path, since):
    """Line numbers of the file's present text that were added or changed after the commit."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, length = int(hunk.group(1)), int(hunk.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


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


def read_known(path):
    """Test names of a known-issues list: a name, then a reason after '#'."""
    if path is None or not path.exists():
        return set()
    names = set()
    for text in path.read_text().splitlines():
        match = re.match(r"^\s*([A-Za-z0-9_]+)\s+#", text)
        if match:
            names.add(match.group(1))
    return names


def unusable(row, known, tests):
    """Why a row's test cannot give a steady unchanged result, or None."""
    if tests is not None and row["test"] not in tests:
        return "not a test that runs in the simulator"
    if row["test"] in known:
        return "in the known-issues list"
    return None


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
    if args.changed_since:
        changed = {path: changed_lines(path, args.changed_since) for path in args.files}
        pool = [c for c in pool if c[1] in changed[c[0]]]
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
    since = f", lines changed since {args.changed_since}" if args.changed_since else ""
    print(f"mutants: {len(new_rows)} rows added to {TABLE.relative_to(ROOT)} "
          f"({want_control} control, {want_data} data, seed {args.seed}{since})")


# RUN
# Entries of the test folder that belong to one simulation run and are never shared with a copy.
RUN_ENTRIES = {"verilator", "verilator-models", "verilator-runtime", "dpi"}
COPY_TEST_DIR = "build/test"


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


def share_inputs(folder, test_dir, sim):
    """Links the generated test inputs of the main test folder into the copy's build/test, so that
    the copy runs the simulator alone. The inputs come from scripts that never read the RTL."""
    source = ROOT / test_dir
    target = folder / COPY_TEST_DIR
    target.mkdir(parents=True, exist_ok=True)
    for entry in source.iterdir():
        if entry.name not in RUN_ENTRIES | {sim, f"{sim}-cache"}:
            (target / entry.name).symlink_to(entry.resolve())


def apply(row, folder):
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it. A text that now stands on exactly one line is taken there.
        moved = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(moved) != 1:
            return False
        number = moved[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = (indent + row["new"]).rstrip() + "\n"
    target.write_text("".join(lines))
    return True


def run_one(args):
    """Runs one row in its own copy and writes its result next to the copy."""
    row = next((row for row in read_table() if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"mutants: no row {args.id} in the table")
    folder = WORK / row["id"]
    outcome = WORK / f"{row['id']}.result"
    outcome.unlink(missing_ok=True)
    copy_repository(folder)
    share_inputs(folder, args.test_dir, args.sim)
    result = "STALE"
    if apply(row, folder):
        # The copy runs its own make, one job, outside the jobserver of the make that called this.
        environment = {key: value for key, value in os.environ.items()
                       if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "CI_TIMING")}
        test = row["test"]
        with (folder / "run.log").open("w") as log:
            try:
                subprocess.run(["make", "--no-print-directory", "test", f"TESTS={test}", "SEED=1",
                                f"SIMS={args.sim}", f"TEST_DIR={COPY_TEST_DIR}",
                                f"TEST_TIMEOUT={args.timeout}", "-o", f"{COPY_TEST_DIR}/prep/{test}.done"],
                               cwd=folder, env=environment, stdout=log, stderr=subprocess.STDOUT,
                               timeout=args.timeout + 120)
                result_file = folder / COPY_TEST_DIR / args.sim / test / "1.result"
                result = result_file.read_text().strip() if result_file.exists() else "NO-RESULT"
            except subprocess.TimeoutExpired:
                result = "TIMEOUT"
    outcome.write_text(result + "\n")
    print(f"{row['id']} {result} {row['test']}")
    return 0


def check(args):
    """Names every picked row whose test is listed as a known issue or does not run in the
    simulator. The report fails such rows, and this check only prints them early."""
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    known = read_known(args.known)
    tests = set(args.tests.split()) if args.tests is not None else None
    bad = [(row, unusable(row, known, tests)) for row in rows if unusable(row, known, tests)]
    for row, reason in bad:
        print(f"mutants: {row['id']} names {row['test']}, which is {reason}, so the step will fail. "
              f"Its verdict needs a test that passes unchanged every time.")
    if not bad:
        print(f"mutants: every test named by the {len(rows)} rows runs in the simulator and is not listed")
    return 0


def report(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    known = read_known(args.known)
    tests = set(args.tests.split()) if args.tests is not None else None
    waived = [row for row in read_table() if row["waiver"]]
    if not rows:
        print("mutants: the table has no rows yet")
        return 0
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1

    # The unchanged result of a test is its seed-1 run in the main test folder.
    def read(path):
        return path.read_text().strip() if path.exists() else "MISSING"

    counts = {}
    failed = 0
    for row in rows:
        baseline = read(ROOT / args.test_dir / args.sim / row["test"] / "1.result")
        result = read(WORK / f"{row['id']}.result")
        reason = unusable(row, known, tests)
        if reason:
            verdict = f"BAD-TEST ({row['test']} is {reason}, {result} with the fault)"
        elif baseline != "PASS":
            verdict = f"NO-BASELINE ({row['test']} gives {baseline} unchanged)"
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


def run(args):
    """make mutants for the named rows, or for all of them."""
    command = ["make", "--no-print-directory", f"-j{args.jobs}", "mutants",
               f"MUTANT_IDS={' '.join(args.ids)}", f"MUTANT_TIMEOUT={args.timeout}"]
    return subprocess.run(command, cwd=ROOT).returncode


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--changed-since", metavar="COMMIT",
                             help="draw only lines added or changed after this commit")
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run", help="make mutants, for the named rows or all")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--sim", help="kept for old command lines, the Makefile picks the simulator")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("ids", nargs="*")
    one_parser = commands.add_parser("run-one", help="one row in its own copy, called by make")
    one_parser.add_argument("--sim", required=True)
    one_parser.add_argument("--test-dir", required=True)
    one_parser.add_argument("--timeout", type=int, default=900)
    one_parser.add_argument("id")
    check_parser = commands.add_parser("check", help="rows whose test cannot give a baseline, called by make")
    check_parser.add_argument("--known", type=Path)
    check_parser.add_argument("--tests", help="names of the tests that run in the simulator")
    check_parser.add_argument("ids", nargs="*")
    report_parser = commands.add_parser("report", help="verdicts from the results, called by make")
    report_parser.add_argument("--sim", required=True)
    report_parser.add_argument("--test-dir", required=True)
    report_parser.add_argument("--known", type=Path)
    report_parser.add_argument("--tests", help="names of the tests that run in the simulator")
    report_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return {"run": run, "run-one": run_one, "check": check, "report": report}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
