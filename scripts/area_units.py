#!/usr/bin/env python3
import argparse
import gzip
import re
import sys
from pathlib import Path

# Each row holds the instance paths listed, less the longer paths of other rows.
ROWS = [
    ("Rate recovery", ["u_ldpc.u_ctrl.u_land.u_rate_rec"]),
    ("HARQ combiner", ["u_ldpc.u_ctrl.u_land.u_harq"]),
    ("Loader", ["u_ldpc.u_ctrl.u_land"]),
    ("Output pass and packer", ["u_ldpc.u_ctrl.u_outpass", "u_ldpc.u_ctrl.u_pack"]),
    ("CRC of output pass and packer", ["u_ldpc.u_ctrl.u_outpass.u_crc", "u_ldpc.u_ctrl.u_pack.u_crc"]),
    ("Code-block sequencer", ["u_ldpc.u_ctrl.u_seq"]),
    ("Code-block control glue", ["u_ldpc.u_ctrl"]),
    ("LDPC intake", ["u_ldpc.u_core.u_intake"]),
    ("LDPC scheduler", ["u_ldpc.u_core.u_sched"]),
    ("LDPC scoreboard", ["u_ldpc.u_core.u_sched.u_board"]),
    ("Check-node array", ["u_ldpc.u_core.u_cn"]),
    ("Shifter", ["u_ldpc.u_core.u_shift"]),
    ("LDPC memories glue", ["u_ldpc.u_core.u_mem"]),
    ("LDPC core glue", ["u_ldpc.u_core"]),
    ("LDPC glue", ["u_ldpc"]),
    ("SISO array", ["u_turbo.u_siso"]),
    ("Turbo control", ["u_turbo.u_ctrl"]),
    ("Turbo interleaver", ["u_turbo.u_qpp"]),
    ("Turbo networks", ["u_turbo.u_rd_net", "u_turbo.u_wr_net"]),
    ("Turbo memories", ["u_turbo.u_mem"]),
    ("Turbo core glue", ["u_turbo"]),
    ("DMA", ["u_dma"]),
    ("Queue", ["u_queue"]),
    ("Registers", ["u_regs"]),
    ("Dispatch", ["u_dispatch"]),
    ("LDPC encoder", ["u_enc"]),
    ("Top glue", [""]),
]

MADE_UP = re.compile(r"_\d+_$")


def read_liberty(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt") as text:
            depth = 0
            cell = None
            pin = None
            for line in text:
                line = re.sub(r'"[^"]*"', "", line)
                match = re.match(r"\s*cell\s*\(\s*([^\s)]+)\s*\)", line)
                if match and depth == 1:
                    cell = {"area": None, "kind": "logic", "outputs": set(), "inputs": set()}
                    cells[match.group(1)] = cell
                elif cell is not None and depth == 2:
                    match = re.match(r"\s*(pin|bus)\s*\(\s*([^\s)]+)\s*\)", line)
                    if match:
                        pin = match.group(2)
                    match = re.match(r"\s*area\s*:\s*([\d.eE+-]+)", line)
                    if match:
                        cell["area"] = float(match.group(1))
                    if re.match(r"\s*(ff|latch|ff_bank|latch_bank)\s*\(", line):
                        cell["kind"] = "register"
                    if re.match(r"\s*memory\s*\(", line):
                        cell["kind"] = "macro"
                elif cell is not None and pin is not None and depth == 3:
                    match = re.match(r"\s*direction\s*:\s*(\w+)", line)
                    if match:
                        cell["outputs" if match.group(1) == "output" else "inputs"].add(pin)
                depth += line.count("{") - line.count("}")
                if depth <= 2:
                    pin = None
                if depth <= 1:
                    cell = None
    return cells


def read_netlist(path, top):
    instances = []
    in_top = False
    current = None
    with open(path) as text:
        for number, line in enumerate(text, 1):
            words = line.split()
            if not words or words[0].startswith("/*"):
                continue
            if words[0] == "module":
                in_top = words[1].split("(")[0] == top
                continue
            if not in_top or words[0] in ("input", "output", "inout", "wire"):
                continue
            if words[0] == "endmodule":
                break
            if current is None:
                match = re.match(r"\s*(\S+)\s+(\\\S+|\S+)\s+\($", line.rstrip())
                if not match:
                    raise ValueError(f"{path}:{number}: unparsed line: {line.strip()}")
                current = (match.group(1), match.group(2).lstrip("\\"), {})
                continue
            if line.strip() == ");":
                instances.append(current)
                current = None
                continue
            match = re.match(r"\s*\.(\w+)\((.*)\),?$", line.rstrip())
            if not match:
                raise ValueError(f"{path}:{number}: unparsed pin line: {line.strip()}")
            nets = re.findall(r"\\\S+|[\w$]+(?:\[\d+\])?", match.group(2).strip("{} "))
            current[2][match.group(1)] = [net.lstrip("\\") for net in nets]
    if current is not None or not instances:
        raise ValueError(f"{path}: no complete cell list for {top}")
    return instances


def common(a, b):
    if a is None:
        return b
    if b is None:
        return a
    length = 0
    while length < min(len(a), len(b)) and a[length] == b[length]:
        length += 1
    return a[:length]


def cone(logic, edges, known):
    result = dict(known)
    for root in logic:
        if root in result:
            continue
        result[root] = None
        stack = [(root, iter(edges[root]))]
        open_cells = {root}
        while stack:
            cell, pending = stack[-1]
            for other in pending:
                if other in open_cells:
                    raise ValueError(f"logic loop through cell {other}")
                if other not in result:
                    result[other] = None
                    open_cells.add(other)
                    stack.append((other, iter(edges[other])))
                    break
            else:
                stack.pop()
                open_cells.discard(cell)
                path = None
                for other in edges[cell]:
                    path = common(path, result[other])
                result[cell] = path
    return result


def attribute(cells, instances):
    drivers = {}
    readers = {}
    for index, (kind, name, pins) in enumerate(instances):
        for pin, nets in pins.items():
            if pin in cells[kind]["outputs"]:
                for net in nets:
                    drivers[net] = index
            elif pin in cells[kind]["inputs"]:
                for net in nets:
                    readers.setdefault(net, []).append(index)
            else:
                raise ValueError(f"cell {name}: {kind} has no pin {pin}")

    # REGISTERS AND MACROS
    known = {}
    logic = []
    for index, (kind, name, _) in enumerate(instances):
        if cells[kind]["kind"] == "logic":
            logic.append(index)
        elif MADE_UP.search(name):
            raise ValueError(f"{cells[kind]['kind']} {name} has no instance path")
        else:
            known[index] = tuple(name.split("."))

    # LOGIC CELLS
    # Gates have made-up names in a flat netlist, so each goes to the deepest instance that holds
    # every register and macro it feeds. A gate that feeds none goes by the registers and macros that
    # feed it instead.
    fan_out = {index: [] for index in known}
    fan_in = {index: [] for index in known}
    for index in logic:
        kind, _, pins = instances[index]
        nets_out = [net for pin, nets in pins.items() if pin in cells[kind]["outputs"] for net in nets]
        nets_in = [net for pin, nets in pins.items() if pin in cells[kind]["inputs"] for net in nets]
        fan_out[index] = [reader for net in nets_out for reader in readers.get(net, [])]
        fan_in[index] = [drivers[net] for net in nets_in if net in drivers]
    sinks = cone(logic, fan_out, known)
    sources = cone(logic, fan_in, known)

    paths = dict(known)
    for index in logic:
        if sinks[index] is not None:
            paths[index] = sinks[index]
        else:
            paths[index] = sources[index] if sources[index] is not None else ()
    return paths


def row_of(path, prefixes):
    dotted = ".".join(path)
    for prefix, row in prefixes:
        if prefix == "" or dotted == prefix or dotted.startswith(prefix + "."):
            return row
    raise ValueError(f"no row holds {dotted}")


def read_summary(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            figures[words[0]] = float(words[1])
    return figures


def main():
    parser = argparse.ArgumentParser(description="Cell area of a flat netlist by unit.")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--summary", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--tolerance", type=float, default=0.01, help="um^2")
    parser.add_argument("liberty", type=Path, nargs="+")
    args = parser.parse_args()

    for path in [args.netlist, args.summary, *args.liberty]:
        if not path.is_file():
            print(f"area-units: {path} is missing", file=sys.stderr)
            return 1
    summary = read_summary(args.summary)
    for key in ("area", "macros"):
        if key not in summary:
            print(f"area-units: no {key} line in {args.summary}", file=sys.stderr)
            return 1

    try:
        cells = read_liberty(args.liberty)
        instances = read_netlist(args.netlist, args.top)
        missing = sorted({kind for kind, _, _ in instances if kind not in cells or cells[kind]["area"] is None})
        if missing:
            raise ValueError(f"no Liberty area for {' '.join(missing)}")
        paths = attribute(cells, instances)
    except ValueError as error:
        print(f"area-units: {error}", file=sys.stderr)
        return 1

    # SUMS
    prefixes = sorted(((prefix, row) for row, listed in ROWS for prefix in listed), key=lambda item: -len(item[0]))
    area = {row: 0.0 for row, _ in ROWS}
    held = {row: 0 for row, _ in ROWS}
    macro_area = {}
    macro_count = {}
    for index, (kind, name, _) in enumerate(instances):
        cell = cells[kind]
        if cell["kind"] == "macro":
            macro_area[kind] = macro_area.get(kind, 0.0) + cell["area"]
            macro_count[kind] = macro_count.get(kind, 0) + 1
            continue
        row = row_of(paths[index], prefixes)
        area[row] += cell["area"]
        if cell["kind"] == "register":
            held[row] += 1
    standard = sum(area.values())
    macros = sum(macro_area.values())
    total = standard + macros

    # TABLE
    print(f"{'Unit':<32} {'Area um^2':>12} {'Share':>7} {'Registers':>10}")
    for row, _ in ROWS:
        if area[row] == 0 and held[row] == 0:
            print(f"{row:<32} {'-':>12} {'-':>7} {'-':>10}  no cells of its own: no registers, its gates go with their loads")
        else:
            print(f"{row:<32} {area[row]:>12.1f} {100 * area[row] / standard:>6.1f}% {held[row]:>10d}")
    print(f"{'Standard cells':<32} {standard:>12.1f} {100.0:>6.1f}% {sum(held.values()):>10d}")
    for kind in sorted(macro_area):
        print(f"{kind + ' x ' + str(macro_count[kind]):<32} {macro_area[kind]:>12.1f}")
    print(f"{'Macros':<32} {macros:>12.1f}  {sum(macro_count.values())} macros")
    print(f"{'Total':<32} {total:>12.1f}")

    # CHECK AGAINST SYNTHESIS
    print(f"synthesis: {summary['area']:.3f} um^2 and {summary['macros']:.0f} macros; "
          f"rows: {total:.3f} um^2 and {sum(macro_count.values())} macros")
    status = 0
    if abs(total - summary["area"]) > args.tolerance:
        print(f"area-units: the rows differ from the synthesis area by more than {args.tolerance} um^2", file=sys.stderr)
        status = 1
    if sum(macro_count.values()) != summary["macros"]:
        print("area-units: the macro count differs from synthesis", file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
