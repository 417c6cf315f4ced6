#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;")
WIRE = re.compile(r"^\s*wire\s+(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;")
MODULE = re.compile(r"^\s*module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^\s*(\S+)\s+(\S+)\s*\(\s*$")
CONNECTION = re.compile(r"^\s*\.(\S+?)\((.*)\)\s*,?\s*$")
IDEAL_OHMS = 0.001


def bits_of(msb, lsb):
    if msb is None:
        return [None]
    msb, lsb = int(msb), int(lsb)
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def bit_name(name, index):
    return name if index is None else f"{name}[{index}]"


def read_netlist(path):
    modules = {}
    module = instance = None
    header = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("/*") or text.startswith("//"):
            continue
        if header:
            header = not text.endswith(");")
            continue
        match = MODULE.match(line)
        if match:
            module = {"ports": {}, "wires": {}, "instances": []}
            modules[match.group(1)] = module
            header = not text.endswith(");")
            continue
        if module is None:
            raise ValueError(f"{path}:{number}: text outside a module")
        if text == "endmodule":
            module = None
            continue
        match = PORT.match(line)
        if match:
            module["ports"][match.group(4)] = (match.group(1), bits_of(match.group(2), match.group(3)))
            module["wires"][match.group(4)] = bits_of(match.group(2), match.group(3))
            continue
        match = WIRE.match(line)
        if match:
            module["wires"][match.group(3)] = bits_of(match.group(1), match.group(2))
            continue
        match = INSTANCE.match(line)
        if match:
            instance = {"cell": match.group(1), "name": match.group(2), "pins": {}}
            module["instances"].append(instance)
            continue
        match = CONNECTION.match(line)
        if match and instance is not None:
            instance["pins"][match.group(1)] = match.group(2).strip()
            continue
        if text == ");":
            instance = None
            continue
        raise ValueError(f"{path}:{number}: line not read: {text}")
    return modules


def expression_bits(expression, wires):
    expression = expression.strip()
    if expression.startswith("{"):
        parts = [part.strip() for part in expression.strip("{} ").split(",")]
    else:
        parts = [expression]
    bits = []
    for part in parts:
        if not part:
            continue
        if re.fullmatch(r"\S+\[\d+\]", part):
            bits.append(part)
        elif part in wires:
            bits += [bit_name(part, index) for index in wires[part]]
        else:
            raise ValueError(f"connection not read: {part}")
    return bits


# Ports of a routed unit, from the header of its netlist.
def unit_ports(path):
    ports = {}
    module = None
    with open(path) as netlist:
        for line in netlist:
            if module is None:
                match = MODULE.match(line)
                if match:
                    module = match.group(1)
                continue
            if re.match(r"^\s*wire\b", line) or re.match(r"^\s*\w+\s+\S+\s*\(", line):
                break
            match = PORT.match(line)
            if match:
                ports[match.group(4)] = (match.group(1), bits_of(match.group(2), match.group(3)))
    return module, ports


class Nets:
    def __init__(self):
        self.parent = {}

    def find(self, key):
        self.parent.setdefault(key, key)
        while self.parent[key] != key:
            self.parent[key] = self.parent[self.parent[key]]
            key = self.parent[key]
        return key

    def join(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[second] = first


def main():
    parser = argparse.ArgumentParser(description="Checks the structural top over its units and writes its ideal wires.")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--levels", nargs="*", default=[])
    parser.add_argument("--ties", required=True, help="tie cells and their output pins, as cell pin pairs")
    parser.add_argument("--pnr", type=Path, default=Path("build/pnr"))
    parser.add_argument("--spef", type=Path)
    parser.add_argument("--unit-list", type=Path)
    parser.add_argument("--port-list", type=Path, help="each port of the top with the units that it reaches")
    parser.add_argument("--report", type=Path, help="the result of the netlist check, also when it fails")
    args = parser.parse_args()

    ties = dict(zip(args.ties.split()[0::2], args.ties.split()[1::2]))
    try:
        modules = read_netlist(args.netlist)
    except (OSError, ValueError) as error:
        print(f"structural top: {error}")
        return 1
    if args.top not in modules:
        print(f"structural top: no module {args.top} in {args.netlist}")
        return 1

    # CELLS
    # The top may hold unit instances, the levels between it and the units, and tie cells alone.
    problems = []
    found = {}
    paths = {}
    tie_count = 0

    def walk(name, prefix):
        nonlocal tie_count
        for instance in modules[name]["instances"]:
            cell = instance["cell"]
            path = prefix + instance["name"].lstrip("\\")
            if cell in args.units:
                found.setdefault(cell, []).append(path)
            elif cell in args.levels and cell in modules:
                walk(cell, path + "/")
            elif cell in ties:
                tie_count += 1
            else:
                problems.append(f"{path} ({cell}) in {name}")

    walk(args.top, "")
    for unit in args.units:
        if len(found.get(unit, [])) != 1:
            problems.append(f"{unit} has {len(found.get(unit, []))} instances, not one")
        else:
            paths[unit] = found[unit][0]
    if problems:
        verdict = [f"structural top: {args.netlist} holds cells other than units and tie cells, or misses a unit:"]
        verdict += [f"  {problem}" for problem in problems]
    else:
        verdict = [f"structural top: {len(paths)} unit instances and {tie_count} tie cells, no other cell"]
    print("\n".join(verdict))
    if args.report:
        args.report.write_text("\n".join(verdict) + "\n")
    if problems:
        return 1
    if not args.spef and not args.unit_list:
        return 0

    # UNITS
    status = 0
    ports = {}
    files = {}
    for unit, path in paths.items():
        base = args.pnr / unit / "results" / "asap7" / unit / "base"
        netlist, parasitics = base / "6_final.v", base / "6_final.spef"
        missing = [str(file) for file in (netlist, parasitics) if not file.is_file()]
        if missing:
            print(f"structural top: {unit} has no routed result: {' '.join(missing)}")
            status = 1
            continue
        module, ports[unit] = unit_ports(netlist)
        if module != unit:
            print(f"structural top: {netlist} holds module {module}, not {unit}")
            status = 1
        files[unit] = (netlist, parasitics)
    if status:
        return status
    if args.unit_list:
        args.unit_list.write_text("".join(f"{paths[unit]} {unit} {files[unit][0]} {files[unit][1]}\n" for unit in args.units))

    # IDEAL WIRES
    # Every net between units, ports and tie cells joins its pins with a resistor of 1 mOhm and
    # no capacitance, so that the extracted wires of the units on each side of it meet.
    nets = Nets()
    pins = []
    tie_paths = []

    def connect(name, prefix):
        module = modules[name]
        for instance in module["instances"]:
            cell = instance["cell"]
            path = prefix + instance["name"].lstrip("\\")
            if cell in args.levels:
                inner = modules[cell]
                for pin, expression in instance["pins"].items():
                    outer_bits = expression_bits(expression, module["wires"])
                    inner_bits = [bit_name(pin, index) for index in inner["ports"][pin][1]]
                    if len(outer_bits) != len(inner_bits):
                        raise ValueError(f"{path}.{pin}: {len(outer_bits)} bits against {len(inner_bits)}")
                    for outer, inner_bit in zip(outer_bits, inner_bits):
                        nets.join((prefix, outer), (path + "/", inner_bit))
                connect(cell, path + "/")
                continue
            for pin, expression in instance["pins"].items():
                bits = expression_bits(expression, module["wires"])
                if cell in ties:
                    tie_paths.append(path)
                    if pin != ties[cell] or len(bits) != 1:
                        raise ValueError(f"{path}.{pin}: not the output of a tie cell")
                    pins.append(((prefix, bits[0]), f"{path}:{pin}", "O"))
                    continue
                if pin not in ports[cell]:
                    raise ValueError(f"{path}.{pin}: no such port in the routed {cell}")
                direction, indexes = ports[cell][pin]
                if len(indexes) != len(bits):
                    raise ValueError(f"{path}.{pin}: {len(bits)} bits against {len(indexes)} in the routed {cell}")
                for bit, index in zip(bits, indexes):
                    letter = {"input": "I", "output": "O", "inout": "B"}[direction]
                    pins.append(((prefix, bit), f"{path}:{bit_name(pin, index)}", letter))

    try:
        top_ports = modules[args.top]["ports"]
        for port, (direction, indexes) in top_ports.items():
            for index in indexes:
                nets.find(("", bit_name(port, index)))
        connect(args.top, "")
    except (KeyError, ValueError) as error:
        print(f"structural top: {error}")
        return 1

    pins_of = {}
    for key, name, letter in pins:
        pins_of.setdefault(nets.find(key), []).append((name, letter))
    groups = {}
    for key in list(nets.parent):
        groups.setdefault(nets.find(key), []).append(key)
    lines = []
    port_lines = []
    count = 0
    for root, members in groups.items():
        nodes = []
        top_names = sorted(bit for scope, bit in members if scope == "")
        for port, (direction, indexes) in top_ports.items():
            for index in indexes:
                if bit_name(port, index) in top_names:
                    nodes.append((bit_name(port, index), "I" if direction == "input" else "O", True))
        nodes += [(name, letter, False) for name, letter in pins_of.get(root, [])]
        reached = sorted({name.split(":")[0] for name, letter in pins_of.get(root, [])} - set(tie_paths))
        port_lines += [f"{node[0]} {' '.join(reached)}\n" for node in nodes if node[2] and reached]
        if len(nodes) < 2:
            continue
        drivers = [node for node in nodes if (node[2] and node[1] == "I") or (not node[2] and node[1] == "O")]
        if len(drivers) != 1:
            print(f"structural top: net {root[0]}{root[1]} has {len(drivers)} drivers")
            status = 1
            continue
        if top_names:
            name = top_names[0]
        else:
            scopes = sorted(members, key=lambda member: (member[0].count("/"), member))
            name = scopes[0][0] + scopes[0][1]
        driver = drivers[0][0]
        lines.append(f"*D_NET {name} 0")
        lines.append("*CONN")
        for node, letter, is_port in nodes:
            lines.append(f"*{'P' if is_port else 'I'} {node} {letter}")
        lines.append("*RES")
        number = 0
        for node, letter, is_port in nodes:
            if node != driver:
                number += 1
                lines.append(f"{number} {driver} {node} {IDEAL_OHMS}")
        lines.append("*END")
        lines.append("")
        count += 1
    if status:
        return status
    if args.spef:
        header = [
            '*SPEF "ieee 1481-1999"', f'*DESIGN "{args.top}"', '*DATE ""', '*VENDOR ""',
            '*PROGRAM "scripts/top_netlist.py"', '*VERSION ""', '*DESIGN_FLOW "NAME_SCOPE LOCAL" "PIN_CAP NONE"',
            "*DIVIDER /", "*DELIMITER :", "*BUS_DELIMITER []", "*T_UNIT 1 NS", "*C_UNIT 1 PF",
            "*R_UNIT 1 OHM", "*L_UNIT 1 HENRY", "",
        ]
        args.spef.write_text("\n".join(header + lines) + "\n")
    if args.port_list:
        args.port_list.write_text("".join(sorted(port_lines)))
        print(f"structural top: {count} nets between units, ports and tie cells, each an ideal wire")
    return 0


if __name__ == "__main__":
    sys.exit(main())
