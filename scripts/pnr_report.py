#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
LIMITS = {"max slew": "slew", "max capacitance": "capacitance", "max fanout": "fanout"}
LIMIT_UNITS = {"slew": "ps", "capacitance": "fF", "fanout": ""}


def read_figures(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "corner":
            figures[f"{words[1]}_{words[2]}"] = float(words[3])
        elif len(words) == 2 and words[0] in ("cells", "macros", "unrouted_nets"):
            figures[words[0]] = int(words[1])
        else:
            match = re.match(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization", line)
            if match:
                figures["area"] = float(match.group(1))
                figures["utilization"] = float(match.group(2))
    return figures


# Every line of the report must be read, and every corner must have the worst pin of each limit
# that is set, so that a report cut short or of another form fails rather than passes.
def read_limits(path):
    problems = []
    limits = {}
    tables = {}
    corner = part = kind = None
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if ended:
            problems.append(f"line {number} after the end: {line.strip()}")
        elif len(words) == 3 and words[0] == "limit" and words[1] in LIMIT_UNITS:
            try:
                limits[words[1]] = None if words[2] == "none" else float(words[2])
            except ValueError:
                problems.append(f"line {number} not read: {line.strip()}")
        elif len(words) == 3 and words[0] == "corner" and words[2] in ("worst", "violators"):
            corner, part, kind = words[1], words[2], None
            if (corner, part) in tables:
                problems.append(f"corner {corner} {part} twice")
            tables[(corner, part)] = {}
        elif words == ["end"]:
            ended = True
        elif corner is None:
            problems.append(f"line {number} before any corner: {line.strip()}")
        elif line.strip() in LIMITS:
            kind = LIMITS[line.strip()]
            tables[(corner, part)][kind] = []
        elif kind is not None and (words[0] == "Pin" or set(line.strip()) == {"-"}):
            continue
        elif kind is not None and len(words) == 5 and words[4] in ("(MET)", "(VIOLATED)"):
            try:
                limit, value, slack = (float(word) for word in words[1:4])
            except ValueError:
                problems.append(f"line {number} not read: {line.strip()}")
                continue
            tables[(corner, part)][kind].append((words[0], limit, value, slack, words[4] == "(VIOLATED)"))
        else:
            problems.append(f"line {number} not read: {line.strip()}")
    if not ended:
        problems.append("no end line")
    missing = [kind for kind in LIMIT_UNITS if kind not in limits]
    if missing:
        problems.append("no limit line for " + " ".join(missing))

    figures = {f"{kind}_limit": limit for kind, limit in limits.items()}
    for corner in CORNERS:
        worst = tables.get((corner, "worst"))
        violators = tables.get((corner, "violators"))
        if worst is None or violators is None:
            problems.append(f"no tables of corner {corner}")
            continue
        for kind in LIMIT_UNITS:
            if limits.get(kind, 0) is None:
                if worst.get(kind) or violators.get(kind):
                    problems.append(f"{corner} {kind} has pins but no limit")
                continue
            rows = worst.get(kind, [])
            if len(rows) != 1:
                problems.append(f"{corner} {kind} has {len(rows)} worst pins, not one")
                continue
            past = violators.get(kind, [])
            if not all(row[4] for row in past) or (rows[0][3] < 0) != bool(past):
                problems.append(f"{corner} {kind} worst pin and pins past the limit disagree")
            figures[f"{corner}_{kind}_slack"] = rows[0][3]
            figures[f"{corner}_{kind}_pin"] = rows[0][0]
            figures[f"{corner}_{kind}_past"] = len(past)
    return figures, problems


def limits_text(row):
    parts = []
    for corner in CORNERS:
        kinds = []
        for kind, unit in LIMIT_UNITS.items():
            if f"{corner}_{kind}_past" in row:
                kinds.append(f"{kind} {row[f'{corner}_{kind}_past']} past "
                             f"(slack {row[f'{corner}_{kind}_slack']:g}{' ' + unit if unit else ''})")
            elif row.get(f"{kind}_limit", 0) is None:
                kinds.append(f"{kind} no limit")
            else:
                kinds.append(f"{kind} -")
        parts.append(f"{corner} " + ", ".join(kinds))
    return "limits " + "; ".join(parts)


def block_report(block, pnr_dir, eq_dir):
    base = pnr_dir / block
    reports = base / "reports" / "asap7" / block / "base"
    logs = base / "logs" / "asap7" / block / "base"
    misses = []
    row = {"block": block}

    # ROUTING
    route_log = logs / "5_2_route.log"
    if not route_log.is_file() or "Complete detail routing" not in route_log.read_text(errors="replace"):
        misses.append("detailed routing did not complete")
    drc_file = reports / "5_route_drc.rpt"
    if drc_file.is_file():
        row["drc"] = sum(1 for line in drc_file.read_text().splitlines() if line.startswith("violation type"))
        if row["drc"] > 0:
            misses.append(f"{row['drc']} router DRC violations")
    else:
        misses.append("no router DRC report")

    # FIGURES
    figures_file = reports / "6_figures.rpt"
    figures = read_figures(figures_file) if figures_file.is_file() else {}
    expected = [f"{c}_{k}" for c in CORNERS for k in ("setup", "hold")]
    expected += ["cells", "macros", "unrouted_nets", "area", "utilization"]
    missing = [key for key in expected if key not in figures]
    if missing:
        misses.append("figures missing: " + " ".join(missing))
    row.update(figures)
    for key in expected[:4]:
        if key in figures and figures[key] < 0:
            misses.append(f"{key.replace('_', ' ')} slack {figures[key]} ps")
    if figures.get("unrouted_nets", 0) > 0:
        misses.append(f"{figures['unrouted_nets']} nets without wires")

    # SLEW, CAPACITANCE AND FANOUT LIMITS
    limits_file = reports / "6_limits.rpt"
    if limits_file.is_file():
        limits, problems = read_limits(limits_file)
        row.update(limits)
        misses += [f"limits report: {problem}" for problem in problems]
        for corner in CORNERS:
            for kind in LIMIT_UNITS:
                past = limits.get(f"{corner}_{kind}_past", 0)
                if past > 0:
                    misses.append(f"{corner} {past} pins past the max {kind} limit, "
                                  f"worst slack {limits[f'{corner}_{kind}_slack']:g} "
                                  f"at {limits[f'{corner}_{kind}_pin']}")
    else:
        misses.append("no limits report")

    # EQUIVALENCE
    result_file = eq_dir / block / "result"
    row["equivalence"] = result_file.read_text().strip() if result_file.is_file() else "not run"
    if row["equivalence"] != "equivalent":
        misses.append(f"equivalence {row['equivalence']}")
    return row, misses


def main():
    parser = argparse.ArgumentParser(description="Figures of laid-out blocks from the layout reports.")
    parser.add_argument("--pnr", type=Path, default=Path("build/pnr"))
    parser.add_argument("--eq", type=Path, default=Path("build/eq"))
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    status = 0
    for block in args.blocks:
        row, misses = block_report(block, args.pnr, args.eq)

        def show(key, form):
            return form.format(row[key]) if key in row else "-"

        print(f"{block}: {show('cells', '{}')} cells, {show('macros', '{}')} macros, "
              f"{show('area', '{:.0f}')} um^2 at {show('utilization', '{:.0f}')}% utilization, "
              f"setup {show('WC_setup', '{:.1f}')} / {show('BC_setup', '{:.1f}')} ps, "
              f"hold {show('WC_hold', '{:.1f}')} / {show('BC_hold', '{:.1f}')} ps (WC / BC), "
              f"{show('drc', '{}')} DRC, {show('unrouted_nets', '{}')} unrouted, {row['equivalence']}")
        print(f"  {limits_text(row)}")
        for miss in misses:
            print(f"  MISS {miss}")
        status |= bool(misses)
    return status


if __name__ == "__main__":
    sys.exit(main())
