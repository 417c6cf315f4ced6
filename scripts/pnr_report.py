#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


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
        for miss in misses:
            print(f"  MISS {miss}")
        status |= bool(misses)
    return status


if __name__ == "__main__":
    sys.exit(main())
