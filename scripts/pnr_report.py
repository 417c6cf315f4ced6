#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
LIMITS = {"max slew": "slew", "max capacitance": "capacitance", "max fanout": "fanout"}
LIMIT_UNITS = {"slew": "ps", "capacitance": "fF", "fanout": ""}

# The clock of syn/abj.sdc, 400 MHz with 50 ps of uncertainty, which every clock of a unit must have.
CLOCK = "clk_i"
CLOCK_PERIOD = 2500.0
CLOCK_UNCERTAINTY = 50.0
COUNTS = ("cells", "macros", "unplaced", "unrouted_nets", "antenna_rule_layers", "antenna_nets",
          "register_clock_pins", "unclocked", "undelayed_ports", "unbudgeted_ports", "exceptions")
NUMBER = re.compile(r"[-+]?([0-9]+\.?[0-9]*|\.[0-9]+)([eE][-+]?[0-9]+)?|[-+]?(inf|infinity|nan)", re.I)


# A number as written, or None. Infinities and nan are numbers here, so that timed() can name them.
def read_number(text):
    return float(text) if NUMBER.fullmatch(text) else None


# A timer gives about 1e42 for a slack with no path and 1e30 for a limit that is not set.
def timed(value):
    return abs(value) < 1e29


def negative(value):
    return value < 0 or str(value).startswith("-")


# Every non-empty line must be read and every figure given once, as in read_limits.
def read_figures(path):
    problems = []
    figures = {}
    clocks = {}

    def keep(table, key, value, number):
        if key in table:
            problems.append(f"line {number} gives {key} again")
        else:
            table[key] = value

    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        area = re.fullmatch(r"Design area (\S+) um\^2 (\S+)% utilization\.", line.strip())
        if len(words) == 4 and words[0] == "corner" and words[2] in ("setup", "hold"):
            value = read_number(words[3])
            if words[1] not in CORNERS:
                problems.append(f"line {number} has an unknown corner: {line.strip()}")
            elif value is None:
                problems.append(f"line {number} not read: {line.strip()}")
            else:
                keep(figures, f"{words[1]}_{words[2]}", value, number)
        elif len(words) == 8 and words[0] == "clock" and words[2::2] == ["period", "setup_uncertainty",
                                                                          "hold_uncertainty"]:
            values = [None if word == "none" else read_number(word) for word in words[3::2]]
            if values[0] is None or any(value is None and word != "none"
                                        for value, word in zip(values, words[3::2])):
                problems.append(f"line {number} not read: {line.strip()}")
            else:
                keep(clocks, words[1], dict(zip(("period", "setup", "hold"), values)), number)
        elif len(words) == 2 and words[0] in COUNTS and re.fullmatch(r"[0-9]+", words[1]):
            keep(figures, words[0], int(words[1]), number)
        elif area and read_number(area[1]) is not None and read_number(area[2]) is not None:
            keep(figures, "area", float(area[1]), number)
            keep(figures, "utilization", float(area[2]), number)
        else:
            problems.append(f"line {number} not read: {line.strip()}")
    return figures, clocks, problems


# Every line of the report must be read, and every corner must have the worst pin of each limit
# that is set, so that a report cut short or of another form fails rather than passes.
def read_limits(path, corners=CORNERS):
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
            limit = None if words[2] == "none" else read_number(words[2])
            if words[1] in limits:
                problems.append(f"line {number} gives the {words[1]} limit again")
            elif limit is None and words[2] != "none" or limit is not None and not timed(limit):
                problems.append(f"line {number} not read: {line.strip()}")
            else:
                limits[words[1]] = limit
        elif len(words) == 3 and words[0] == "corner" and words[2] in ("worst", "violators"):
            corner, part, kind = words[1], words[2], None
            if corner not in CORNERS:
                problems.append(f"line {number} has an unknown corner: {line.strip()}")
            if (corner, part) in tables:
                problems.append(f"corner {corner} {part} twice")
            tables[(corner, part)] = {}
        elif words == ["end"]:
            ended = True
        elif corner is None:
            problems.append(f"line {number} before any corner: {line.strip()}")
        elif line.strip() in LIMITS:
            kind = LIMITS[line.strip()]
            if kind in tables[(corner, part)]:
                problems.append(f"corner {corner} {part} has two {kind} tables")
            tables[(corner, part)][kind] = []
        elif kind is not None and (words[0] == "Pin" or set(line.strip()) == {"-"}):
            continue
        elif kind is not None and len(words) == 5 and words[4] in ("(MET)", "(VIOLATED)"):
            numbers = [read_number(word) for word in words[1:4]]
            if None in numbers or not all(timed(figure) for figure in numbers):
                problems.append(f"line {number} not read: {line.strip()}")
                continue
            limit, value, slack = numbers
            tables[(corner, part)][kind].append((words[0], limit, value, slack, words[4] == "(VIOLATED)"))
        else:
            problems.append(f"line {number} not read: {line.strip()}")
    if not ended:
        problems.append("no end line")
    missing = [kind for kind in LIMIT_UNITS if kind not in limits]
    if missing:
        problems.append("no limit line for " + " ".join(missing))
    # ASAP7 sets no fanout limit, but a slew or capacitance limit that is not set checks nothing.
    for kind in ("slew", "capacitance"):
        if kind in limits and limits[kind] is None:
            problems.append(f"no max {kind} limit is set")

    figures = {f"{kind}_limit": limit for kind, limit in limits.items()}
    for corner in corners:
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


def limits_text(row, corners=CORNERS):
    parts = []
    for corner in corners:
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


# A violation is its type line and the indented lines under it. Any other line means a report
# of another form, which fails rather than counts as clean.
def read_drc(path):
    count = 0
    stray = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if line.startswith("violation type:"):
            count += 1
        elif count and line[0].isspace() and words[0] in ("srcs:", "comment:", "bbox"):
            continue
        else:
            stray.append(f"line {number} ({line.strip()})")
    problems = []
    if stray:
        problems.append(f"{stray[0]} is not part of a violation"
                        + (f" ({len(stray)} such lines)" if len(stray) > 1 else ""))
    return count, problems


# The last count of the router, after its final iteration or a later repair pass.
def read_route_log(path):
    text = path.read_text(errors="replace")
    counts = re.findall(r"Number of violations = ([0-9]+)", text)
    return "Complete detail routing" in text, int(counts[-1]) if counts else None


# The equivalence job file belongs to the checker, so tools/eq_job.py reads it.
def equivalence_qualifier(job_file):
    import importlib.util
    spec = importlib.util.spec_from_file_location(
        "eq_job", Path(__file__).resolve().parent.parent / "tools" / "eq_job.py")
    eq_job = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(eq_job)
    return eq_job.x_qualifier(job_file)


def block_report(block, pnr_dir, eq_dir):
    base = pnr_dir / block
    reports = base / "reports" / "asap7" / block / "base"
    logs = base / "logs" / "asap7" / block / "base"
    misses = []
    row = {"block": block}

    # ROUTING
    route_log = logs / "5_2_route.log"
    if route_log.is_file():
        complete, violations = read_route_log(route_log)
        if not complete:
            misses.append("detailed routing did not complete")
        if violations is None:
            misses.append("no violation count of the router in its log")
        elif violations > 0:
            misses.append(f"the router ended with {violations} violations")
    else:
        misses.append("no route log")
    drc_file = reports / "5_route_drc.rpt"
    if drc_file.is_file():
        row["drc"], problems = read_drc(drc_file)
        if row["drc"] > 0:
            misses.append(f"{row['drc']} router DRC violations")
        misses += [f"DRC report: {problem}" for problem in problems]
    else:
        misses.append("no router DRC report")

    # FIGURES
    figures_file = reports / "6_figures.rpt"
    if figures_file.is_file():
        figures, clocks, problems = read_figures(figures_file)
        misses += [f"figures report: {problem}" for problem in problems]
    else:
        figures, clocks = {}, {}
        misses.append("no figures report")
    slacks = [f"{c}_{k}" for c in CORNERS for k in ("setup", "hold")]
    expected = slacks + list(COUNTS) + ["area", "utilization"]
    missing = [key for key in expected if key not in figures]
    if figures_file.is_file() and CLOCK not in clocks:
        missing.append(f"clock {CLOCK}")
    if missing:
        misses.append("figures missing: " + ", ".join(missing))
    row.update({key: value for key, value in figures.items() if key not in slacks})
    for key in slacks:
        if key not in figures:
            continue
        corner, check = key.split("_")
        if not timed(figures[key]):
            misses.append(f"{corner} {check} slack missing, the timer gave {figures[key]!r}")
            continue
        row[key] = figures[key]
        if negative(figures[key]):
            misses.append(f"{corner} {check} slack {figures[key]!r} ps")

    # PLACEMENT, WIRES AND ANTENNAS
    for key, text in (("unplaced", "instances not placed"), ("unrouted_nets", "nets without wires"),
                      ("antenna_nets", "nets past the antenna rules")):
        if figures.get(key, 0) > 0:
            misses.append(f"{figures[key]} {text}")

    # CLOCK AND PORT DELAYS
    for name, clock in clocks.items():
        if not timed(clock["period"]) or abs(clock["period"] - CLOCK_PERIOD) > 1e-3:
            misses.append(f"clock {name} period {clock['period']!r} ps, not {CLOCK_PERIOD:g} ps")
        for check in ("setup", "hold"):
            if clock[check] is None:
                misses.append(f"clock {name} has no {check} uncertainty")
            elif not timed(clock[check]) or abs(clock[check] - CLOCK_UNCERTAINTY) > 1e-3:
                misses.append(f"clock {name} {check} uncertainty {clock[check]!r} ps, "
                              f"not {CLOCK_UNCERTAINTY:g} ps")
    if figures.get("unclocked", 0) > 0:
        misses.append(f"{figures['unclocked']} of {figures.get('register_clock_pins', '?')} register "
                      f"clock pins not reached by a clock")
    if figures.get("undelayed_ports", 0) > 0:
        misses.append(f"{figures['undelayed_ports']} ports without a min and a max delay on both edges "
                      f"(named in the final report log)")
    if figures.get("unbudgeted_ports", 0) > 0:
        misses.append(f"{figures['unbudgeted_ports']} outputs without a load and a slew limit, "
                      f"named in the final report log")
    if figures.get("exceptions", 0) > 0:
        misses.append(f"{figures['exceptions']} timing exceptions or path overrides in the constraints")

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
    else:
        qualifier = equivalence_qualifier(eq_dir / block / "job.yaml")
        if qualifier is None:
            misses.append("equivalence job file gives no known treatment of x in the RTL")
        elif qualifier:
            row["equivalence"] += f" ({qualifier})"
    return row, misses


# ASSEMBLED TIMING
# The figures of syn/top_timing.tcl, one file for each corner. Every line must be read.
TOP_PATHS = ("recovery", "removal", "border_setup", "border_hold")
TOP_COUNTS = ("ports_without_delay", "border_pins", "floating_nets", "unannotated_drivers", "partially_annotated_drivers",
              "unloaded_drivers", "run_seconds", "peak_kib")
CLOCK_LINE = re.compile(r"clock (\S+) registers (\d+) median (-?[\d.]+) delay (-?[\d.]+) after (-?[\d.]+) pin (\S+)$")


def read_top_figures(path, corner):
    figures = {"clocks": {}}
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        clock = CLOCK_LINE.match(line)
        try:
            if not words:
                continue
            elif words == ["corner", corner]:
                figures["corner"] = corner
            elif clock:
                figures["clocks"][clock.group(1)] = {
                    "registers": int(clock.group(2)), "median": float(clock.group(3)),
                    "delay": float(clock.group(4)), "after": float(clock.group(5)), "pin": clock.group(6)}
            elif len(words) == 2 and words[0] in ("clock_latest", "setup", "hold"):
                figures[words[0]] = float(words[1])
            elif len(words) == 2 and words[0] in TOP_PATHS and words[1] == "none":
                figures[words[0]] = None
            elif len(words) == 4 and words[0] in TOP_PATHS:
                figures[words[0]] = (float(words[1]), words[2], words[3])
            elif len(words) == 6 and words[0] == "port_reference" and words[2] == "inputs" and words[4] == "outputs":
                figures.setdefault("port_references", []).append((words[1], int(words[3]), int(words[5])))
            elif len(words) == 2 and words[0] in TOP_COUNTS:
                figures[words[0]] = int(words[1])
            else:
                problems.append(f"line {number} not read: {line.strip()}")
        except ValueError:
            problems.append(f"line {number} not read: {line.strip()}")
    return figures, problems


def top_report(top_dir):
    misses = []
    lines = []

    # STRUCTURAL TOP
    units = []
    units_file = top_dir / "units"
    if units_file.is_file():
        units = [line.split()[0] for line in units_file.read_text().splitlines() if line.strip()]
    else:
        misses.append(f"no unit list {units_file}")
    structure_file = top_dir / "structure.rpt"
    structure = structure_file.read_text().strip() if structure_file.is_file() else ""
    if not re.fullmatch(r"structural top: \d+ unit instances and \d+ tie cells, no other cell", structure):
        misses.append(f"structural top not checked or not clean: {structure or 'no ' + str(structure_file)}")
    result_file = top_dir / "eq" / "result"
    equivalence = result_file.read_text().strip() if result_file.is_file() else "not run"
    if equivalence != "equivalent":
        misses.append(f"equivalence of the structural top {equivalence}")
    lines.append(f"  {structure or 'structural top: not checked'}; equivalence with the RTL: {equivalence}")

    # CORNERS
    slacks = []
    for corner in CORNERS:
        figures_file = top_dir / corner / "figures.rpt"
        limits_file = top_dir / corner / "limits.rpt"
        if not figures_file.is_file():
            misses.append(f"{corner}: no figures {figures_file}")
            slacks.append(f"{corner} -")
            continue
        figures, problems = read_top_figures(figures_file, corner)
        misses += [f"{corner} figures: {problem}" for problem in problems]
        expected = ("corner", "clock_latest", "setup", "hold") + TOP_PATHS + TOP_COUNTS
        missing = [key for key in expected if key not in figures]
        if missing:
            misses.append(f"{corner}: figures missing: {' '.join(missing)}")
        clocks = figures["clocks"]
        if sorted(clocks) != sorted(units):
            misses.append(f"{corner}: clock lines for {' '.join(sorted(clocks)) or 'no unit'}, "
                          f"not for the units {' '.join(sorted(units))}")
        latest = figures.get("clock_latest")
        for unit, clock in clocks.items():
            if latest is None or abs(clock["after"] - latest) > 0.1:
                misses.append(f"{corner}: the median clock pin of {unit} is reached at {clock['after']} ps, "
                              f"not at the common {latest} ps")
        for key in ("setup", "hold"):
            if key in figures and figures[key] < 0:
                misses.append(f"{corner} {key} slack {figures[key]} ps")
        for key in TOP_PATHS:
            if key in figures and figures[key] is None:
                misses.append(f"{corner}: no {key.replace('_', ' ')} path found")
            elif key in figures and figures[key][0] < 0:
                misses.append(f"{corner} {key.replace('_', ' ')} slack {figures[key][0]} ps "
                              f"from {figures[key][1]} to {figures[key][2]}")
        if figures.get("border_pins", 1) <= 0:
            misses.append(f"{corner}: no unit border pins")
        if not figures.get("port_references"):
            misses.append(f"{corner}: no port delays set")
        for key in ("ports_without_delay", "floating_nets", "unannotated_drivers", "partially_annotated_drivers"):
            if figures.get(key, 0) != 0:
                misses.append(f"{corner}: {figures[key]} {key.replace('_', ' ')}")

        limits = {}
        if limits_file.is_file():
            limits, problems = read_limits(limits_file, (corner,))
            misses += [f"{corner} limits report: {problem}" for problem in problems]
            for kind in LIMIT_UNITS:
                past = limits.get(f"{corner}_{kind}_past", 0)
                if past > 0:
                    misses.append(f"{corner} {past} pins past the max {kind} limit, "
                                  f"worst slack {limits[f'{corner}_{kind}_slack']:g} "
                                  f"at {limits[f'{corner}_{kind}_pin']}")
        else:
            misses.append(f"{corner}: no limits report {limits_file}")

        def path_text(key):
            value = figures.get(key)
            return "-" if value is None else f"{value[0]:.1f} ps from {value[1]} to {value[2]}"

        def number(key, form="{:.1f}"):
            return form.format(figures[key]) if key in figures else "-"

        slacks.append(f"{corner} setup {number('setup')} / hold {number('hold')} ps")
        lines.append(f"  {corner} across unit borders: setup {path_text('border_setup')}")
        lines.append(f"  {corner} across unit borders: hold {path_text('border_hold')}")
        lines.append(f"  {corner} resets: recovery {path_text('recovery')}")
        lines.append(f"  {corner} resets: removal {path_text('removal')}")
        lines.append(f"  {corner} port delays from " + ", ".join(
            f"{name} ({inputs} inputs, {outputs} outputs)" for name, inputs, outputs in figures.get("port_references", [])))
        lines.append(f"  {corner} clock into the units (median pins at {number('clock_latest')} ps): "
                     + ", ".join(f"{unit} +{clock['delay']:.1f}" for unit, clock in sorted(clocks.items())))
        lines.append(f"  {corner} {limits_text(limits, (corner,))}; {number('border_pins', '{}')} border pins, "
                     f"{number('floating_nets', '{}')} floating nets, {number('unannotated_drivers', '{}')} unannotated "
                     f"and {number('partially_annotated_drivers', '{}')} partly annotated drivers "
                     f"({number('unloaded_drivers', '{}')} drivers without load); run "
                     f"{number('run_seconds', '{}')} s, peak {number('peak_kib', '{}')} KiB")
    print(f"abj_top (routed units timed together): {', '.join(slacks)}")
    for line in lines:
        print(line)
    for miss in misses:
        print(f"  MISS {miss}")
    return bool(misses)


def main():
    parser = argparse.ArgumentParser(description="Figures of laid-out blocks from the layout reports.")
    parser.add_argument("--pnr", type=Path, default=Path("build/pnr"))
    parser.add_argument("--eq", type=Path, default=Path("build/eq"))
    parser.add_argument("--top", type=Path, help="the folder of the assembled timing check")
    parser.add_argument("blocks", nargs="*")
    args = parser.parse_args()
    if args.top:
        return top_report(args.top)
    if not args.blocks:
        parser.error("name the blocks, or give --top")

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
