#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RULE = re.compile(r"^(\S+)\s+(function|ifndef|line|file)\b\s*(.*?)\s*#\s*(\S.*)$")


# DATA FILES
def points(path):
    """Yield (fields, count) for every point of one Verilator coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, _, count = row[3:].rstrip("\n").rpartition("' ")
            fields = {}
            for item in key.split("\x01"):
                name, _, value = item.partition("\x02")
                if name:
                    fields[name] = value
            yield fields, int(count)


def line_set(fields):
    spans = fields.get("S") or fields.get("l", "")
    lines = set()
    for span in spans.split(","):
        if "-" in span:
            first, last = span.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif span:
            lines.add(int(span))
    return lines


def rtl_name(name):
    path = Path(name)
    if path.is_absolute():
        try:
            path = path.relative_to(ROOT)
        except ValueError:
            return None
    text = path.as_posix()
    return text if text.startswith("rtl/") else None


# EXCLUSIONS
def matching_end(lines, start, opener, closer):
    depth = 0
    for number in range(start, len(lines)):
        code = lines[number].split("//")[0]
        depth += len(opener.findall(code)) - len(closer.findall(code))
        if depth <= 0:
            return number
    return len(lines) - 1


def rule_lines(source, kind, argument):
    """Line numbers (from 1) of one file that one exclusion rule takes out."""
    text = source.read_text().splitlines()
    taken = set()
    if kind == "file":
        return set(range(1, len(text) + 1))
    if kind == "function":
        head = re.compile(r"\bfunction\b.*\b" + re.escape(argument) + r"\s*\(")
        for number, code in enumerate(text):
            if head.search(code):
                end = matching_end(text, number, re.compile(r"\bfunction\b"), re.compile(r"\bendfunction\b"))
                taken.update(range(number + 1, end + 2))
    elif kind == "ifndef":
        head = re.compile(r"^\s*`ifndef\s+" + re.escape(argument) + r"\b")
        for number, code in enumerate(text):
            if head.search(code):
                end = matching_end(text, number, re.compile(r"`if(n?def)?\b"), re.compile(r"`endif\b"))
                taken.update(range(number + 1, end + 2))
    elif kind == "line":
        wanted = " ".join(argument.split())
        for number, code in enumerate(text):
            if wanted in " ".join(code.split()):
                taken.add(number + 1)
    return taken


def read_exclusions(path):
    rules, problems = [], []
    if not path.exists():
        return rules, problems
    for number, row in enumerate(path.read_text().splitlines(), 1):
        if not row.strip() or row.lstrip().startswith("#"):
            continue
        match = RULE.match(row)
        if not match:
            problems.append(f"{path}:{number}: each rule is FILE KIND [ARGUMENT] # REASON")
            continue
        pattern, kind, argument, reason = match.groups()
        files = sorted(p.relative_to(ROOT).as_posix() for p in ROOT.glob(pattern))
        if not files:
            problems.append(f"{path}:{number}: no file matches {pattern}")
        rules.append({"where": f"{path}:{number}", "files": files, "kind": kind,
                      "argument": argument, "taken": {f: rule_lines(ROOT / f, kind, argument) for f in files},
                      "used": 0})
    return rules, problems


# SHIPPED SOURCES
def shipped_sources(lists):
    sources = set()
    for name in lists:
        for row in (ROOT / name).read_text().splitlines():
            row = row.strip()
            if row.startswith("rtl/") and row.endswith(".sv") and not row.endswith("_pkg.sv"):
                sources.add(row)
    return sources


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--known", type=Path)
    parser.add_argument("--sources", nargs="*", default=[])
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("results", nargs="*")
    args = parser.parse_args()

    status = 0
    known = set()
    if args.known and args.known.exists():
        for row in args.known.read_text().splitlines():
            match = re.match(r"^\s*([A-Za-z0-9_]+)\s+#", row)
            if match:
                known.add(match.group(1))

    # MERGE
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    files_read = 0
    for result in args.results:
        result = Path(result)
        data = result.with_suffix(".dat")
        test = result.parent.name
        outcome = result.read_text().strip() if result.exists() else "MISSING"
        if not data.exists():
            if outcome != "PASS" and test in known:
                print(f"coverage: no data from {result.with_suffix('')} ({outcome}, known issue), left out")
            else:
                print(f"coverage: no data from {result.with_suffix('')} ({outcome})")
                status = 1
            continue
        files_read += 1
        for fields, count in points(data):
            kind = fields.get("t", "")
            if kind in ("line", "branch"):
                name = rtl_name(fields.get("f", ""))
                if name is None:
                    continue
                for line in line_set(fields):
                    line_hits[name][line] = max(line_hits[name].get(line, 0), count)
                if kind == "branch":
                    branch_hits[(name, int(fields["l"]), fields.get("n"), fields.get("o"))] += count
            elif kind == "user":
                cover_hits[("property", fields.get("f"), fields.get("l"), fields.get("o"))] += count
            elif kind == "covergroup" or fields.get("page", "").startswith("v_covergroup"):
                cover_hits[("bin", fields.get("f"), fields.get("l"), fields.get("h"))] += count
    if files_read == 0:
        print("coverage: no coverage data was read")
        return 1

    # EXCLUDE
    rules, problems = read_exclusions(args.exclusions)
    for problem in problems:
        print(f"coverage: {problem}")
        status = 1
    excluded = defaultdict(set)
    for rule in rules:
        for name, taken in rule["taken"].items():
            reached = taken & set(line_hits.get(name, {}))
            rule["used"] += len(reached)
            excluded[name] |= reached
    for rule in rules:
        if rule["used"] == 0:
            print(f"coverage: {rule['where']} excludes no measured line")
            status = 1
    for name, taken in excluded.items():
        for line in taken:
            line_hits[name].pop(line, None)
    for key in [key for key in branch_hits if key[1] in excluded.get(key[0], ())]:
        del branch_hits[key]

    # CODE COVERAGE
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    missed = defaultdict(list)
    for name, hits in line_hits.items():
        for line, count in hits.items():
            per_file[name][1] += 1
            if count > 0:
                per_file[name][0] += 1
            else:
                missed[name].append(line)
    branch_missed = defaultdict(list)
    for (name, line, column, arm), count in branch_hits.items():
        per_file[name][3] += 1
        if count > 0:
            per_file[name][2] += 1
        else:
            branch_missed[name].append(f"{line}:{arm}")

    lines_hit = sum(v[0] for v in per_file.values())
    lines_all = sum(v[1] for v in per_file.values())
    branches_hit = sum(v[2] for v in per_file.values())
    branches_all = sum(v[3] for v in per_file.values())
    print(f"{'file':32} {'lines':>18} {'branches':>18}")
    for name in sorted(per_file):
        lh, la, bh, ba = per_file[name]
        print(f"{name:32} {lh:6}/{la:<6} {percent(lh, la):5.1f}% {bh:6}/{ba:<6} {percent(bh, ba):5.1f}%")
    print(f"{'total':32} {lines_hit:6}/{lines_all:<6} {percent(lines_hit, lines_all):5.1f}% "
          f"{branches_hit:6}/{branches_all:<6} {percent(branches_hit, branches_all):5.1f}%")

    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "missed.txt", "w") as report:
        for name in sorted(set(missed) | set(branch_missed)):
            report.write(f"{name} lines {' '.join(map(str, sorted(missed[name])))}\n")
            report.write(f"{name} branches {' '.join(sorted(branch_missed[name], key=lambda a: int(a.split(':')[0])))}\n")
    print(f"lines and branches never reached are listed in {args.out / 'missed.txt'}")

    if lines_all == 0 or branches_all == 0:
        print("coverage: no RTL line or branch in the data")
        status = 1
    for kind, hit, total in (("line", lines_hit, lines_all), ("branch", branches_hit, branches_all)):
        if percent(hit, total) < args.min:
            print(f"coverage: {kind} coverage {percent(hit, total):.1f}% is below {args.min:g}%")
            status = 1
    for source in sorted(shipped_sources(args.sources)):
        if source not in per_file and source not in excluded:
            print(f"coverage: no test reaches {source}")
            status = 1

    # COVER POINTS
    hit = sum(1 for count in cover_hits.values() if count > 0)
    print(f"cover points {hit} of {len(cover_hits)} hit")
    for (kind, name, line, label), count in sorted(cover_hits.items(), key=lambda item: str(item[0])):
        if count == 0:
            print(f"coverage: cover {kind} never hit: {name}:{line} {label}")
            status = 1
    if not cover_hits:
        print("coverage: the data holds no cover point")
        status = 1

    print("coverage: " + ("passed" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
