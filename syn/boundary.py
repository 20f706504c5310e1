#!/usr/bin/env python3
# =============================================================================
# boundary.py : unit outputs not driven by a flip-flop
# =============================================================================

import json
import sys
from collections import defaultdict

# ---- Cell classes ------------------------------------------------------------

FLOPS = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
    "$dffsr", "$dffsre",
}
WIRES = {"$buf", "$pos"}
CONSTANT = {"0", "1", "x", "z"}


# ---- Netlist -----------------------------------------------------------------

class Module:
    def __init__(self, name, body):
        self.name = name
        self.ports = body["ports"]
        self.cells = body["cells"]
        self.driver = {}
        self.readers = defaultdict(list)
        self.inputs = {}
        for port, info in self.ports.items():
            for index, bit in enumerate(info["bits"]):
                if info["direction"] == "input":
                    self.inputs[bit] = (port, index)
                else:
                    self.readers[bit].append(("port", port))
        for cell_name, cell in self.cells.items():
            directions = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                for index, bit in enumerate(bits):
                    if directions.get(port) == "output":
                        self.driver[bit] = (cell_name, port, index)
                    else:
                        self.readers[bit].append((cell_name, port))


class Design:
    def __init__(self, path):
        with open(path) as handle:
            modules = json.load(handle)["modules"]
        self.modules = {name: Module(name, body) for name, body in modules.items()}
        self.memo = {}

    # Source of one bit inside a module: ("flop",), ("const",), ("input", port,
    # index) or ("logic", cell type). Submodules and wire cells are looked
    # through, so a result names the first cell that is neither.
    def source(self, module, bit, depth=0):
        if isinstance(bit, str) and bit in CONSTANT:
            return ("const",)
        key = (module.name, bit)
        if key in self.memo:
            return self.memo[key]
        if depth > 200:
            raise RuntimeError(f"wire chain too deep at {module.name} bit {bit}")
        if bit in module.inputs:
            result = ("input",) + module.inputs[bit]
        elif bit not in module.driver:
            result = ("undriven",)
        else:
            cell_name, port, index = module.driver[bit]
            cell = module.cells[cell_name]
            kind = cell["type"]
            if kind in FLOPS:
                result = ("flop",)
            elif kind == "$memrd_v2":
                clocked = int(str(cell["parameters"].get("CLK_ENABLE", "0")), 2) != 0
                result = ("flop",) if clocked else ("logic", kind)
            elif kind in WIRES:
                result = self.source(module, cell["connections"]["A"][index], depth + 1)
            elif kind in self.modules:
                child = self.modules[kind]
                inner = self.source(child, child.ports[port]["bits"][index], depth + 1)
                if inner[0] == "input":
                    outer_bit = cell["connections"][inner[1]][inner[2]]
                    result = self.source(module, outer_bit, depth + 1)
                else:
                    result = inner
            else:
                result = ("logic", kind)
        self.memo[key] = result
        return result


    # Combinational cone of one bit: the most RTL cells on a path from a
    # flip-flop, the most from each input port bit, and the cell types seen.
    def cone(self, module, bit, depth=0):
        if isinstance(bit, str) and bit in CONSTANT:
            return (0, {}, frozenset())
        key = ("cone", module.name, bit)
        if key in self.memo:
            return self.memo[key]
        if depth > 400:
            raise RuntimeError(f"cone too deep at {module.name} bit {bit}")
        if bit in module.inputs:
            result = (None, {module.inputs[bit]: 0}, frozenset())
        elif bit not in module.driver:
            result = (0, {}, frozenset())
        else:
            cell_name, port, index = module.driver[bit]
            cell = module.cells[cell_name]
            kind = cell["type"]
            clocked = kind == "$memrd_v2" and int(str(cell["parameters"].get("CLK_ENABLE", "0")), 2)
            if kind in FLOPS or clocked:
                result = (0, {}, frozenset())
            elif kind in WIRES:
                result = self.cone(module, cell["connections"]["A"][index], depth + 1)
            elif kind in self.modules:
                child = self.modules[kind]
                inner = self.cone(child, child.ports[port]["bits"][index], depth + 1)
                result = (inner[0], {}, inner[2])
                for (child_port, child_index), steps in inner[1].items():
                    outer = self.cone(module, cell["connections"][child_port][child_index], depth + 1)
                    result = merge(result, outer, steps)
            else:
                directions = cell.get("port_directions", {})
                result = (None, {}, frozenset())
                for name, bits in cell["connections"].items():
                    if directions.get(name) != "input":
                        continue
                    for source in bits:
                        result = merge(result, self.cone(module, source, depth + 1), 1)
                result = (result[0], result[1], result[2] | {kind})
        self.memo[key] = result
        return result


    # Longest chain of RTL cells from a bit to a flip-flop input or to an
    # output port of the module, looking through submodules.
    def fanout(self, module, bit, depth=0):
        if isinstance(bit, str):
            return 0
        key = ("fanout", module.name, bit)
        if key in self.memo:
            return self.memo[key]
        if depth > 400:
            raise RuntimeError(f"fan-out too deep at {module.name} bit {bit}")
        self.memo[key] = 0
        longest = 0
        for cell_name, port in module.readers.get(bit, []):
            if cell_name == "port":
                continue
            cell = module.cells[cell_name]
            kind = cell["type"]
            if kind in FLOPS or kind in ("$memwr_v2", "$memrd_v2", "$scopeinfo"):
                continue
            outputs = [name for name, direction in cell.get("port_directions", {}).items()
                       if direction == "output"]
            if kind in self.modules:
                child = self.modules[kind]
                for index, value in enumerate(cell["connections"][port]):
                    if value != bit:
                        continue
                    inner = self.fanout(child, child.ports[port]["bits"][index], depth + 1)
                    longest = max(longest, inner)
                    through = self.through(child).get(child.ports[port]["bits"][index], [])
                    for name, out_index in through:
                        out_bit = cell["connections"][name][out_index]
                        longest = max(longest, self.fanout(module, out_bit, depth + 1))
                continue
            steps = 0 if kind in WIRES else 1
            for name in outputs:
                for out_bit in cell["connections"][name]:
                    longest = max(longest, steps + self.fanout(module, out_bit, depth + 1))
        self.memo[key] = longest
        return longest

    # Output port bits that an input bit of a module reaches without a flip-flop
    def through(self, module):
        key = ("through", module.name)
        if key not in self.memo:
            paths = defaultdict(list)
            for name, info in module.ports.items():
                if info["direction"] != "output":
                    continue
                for index, bit in enumerate(info["bits"]):
                    for in_port, in_index in self.cone(module, bit)[1]:
                        paths[module.ports[in_port]["bits"][in_index]].append((name, index))
            self.memo[key] = paths
        return self.memo[key]


def merge(into, cone, steps):
    flop = into[0]
    if cone[0] is not None:
        flop = cone[0] + steps if flop is None else max(flop, cone[0] + steps)
    inputs = dict(into[1])
    for key, value in cone[1].items():
        inputs[key] = max(inputs.get(key, 0), value + steps)
    return (flop, inputs, into[2] | cone[2])


# ---- Report ------------------------------------------------------------------

# Cells and ports that read a bit, through wire cells
def readers(module, bit):
    names = set()
    for name, port in module.readers.get(bit, []):
        cell = module.cells.get(name)
        if cell is not None and cell["type"] in WIRES:
            index = cell["connections"]["A"].index(bit)
            names |= readers(module, cell["connections"]["Y"][index])
        else:
            names.add(name)
    return names


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: boundary.py NETLIST.json EXCEPTIONS TOP")
    design = Design(sys.argv[1])
    top = design.modules[sys.argv[3]]

    # unit instance -> port -> [bits, driver types, receivers]
    found = {}
    for instance, cell in sorted(top.cells.items()):
        if cell["type"] not in design.modules:
            continue
        unit = design.modules[cell["type"]]
        for port, bits in cell["connections"].items():
            if unit.ports[port]["direction"] != "output":
                continue
            for index, bit in enumerate(bits):
                receivers = readers(top, bit) - {instance}
                receivers = {("lane port" if name == "port" else name) for name in receivers}
                units = {name for name in receivers if name in top.cells
                         and top.cells[name]["type"] in design.modules}
                glue = {name for name in receivers if name in top.cells and name not in units}
                if not units and not glue:
                    continue
                kind = design.source(unit, unit.ports[port]["bits"][index])
                if kind[0] == "input":
                    kind = design.source(top, cell["connections"][kind[1]][kind[2]])
                    if kind[0] == "flop" or kind[0] == "const" or kind[0] == "input":
                        continue
                    kind = ("through", kind[1] if len(kind) > 1 else kind[0])
                if kind[0] in ("flop", "const"):
                    continue
                entry = found.setdefault((instance, port), [0, set(), set(), 0, set(), 0])
                entry[0] += 1
                for name in units:
                    receiver = top.cells[name]
                    child = design.modules[receiver["type"]]
                    for in_port, in_bits in receiver["connections"].items():
                        for in_index, in_bit in enumerate(in_bits):
                            if in_bit == bit and child.ports[in_port]["direction"] == "input":
                                entry[5] = max(entry[5], design.fanout(
                                    child, child.ports[in_port]["bits"][in_index]))
                entry[2].update(units)
                if glue:
                    entry[2].add("lane logic")
                flop, inputs, kinds = design.cone(unit, unit.ports[port]["bits"][index])
                entry[1].update(kinds or {kind[-1]})
                entry[3] = max(entry[3], flop or 0, *inputs.values())
                entry[4].update(name for name, _ in inputs)

    exceptions = {}
    with open(sys.argv[2]) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{sys.argv[2]}:{number}: instance, port and reason expected")
            exceptions[(fields[0], fields[1])] = fields[2]

    failed = 0
    print("| instance | port | bits | depth | cells | from inputs | received by | receiver depth "
          "| status |")
    print("|---|---|---|---|---|---|---|---|---|")
    for (instance, port), entry in sorted(found.items()):
        count, kinds, receivers, depth, inputs, receiver_depth = entry
        listed = (instance, port) in exceptions
        failed += not listed
        print(f"| {instance} | {port} | {count} | {depth} | {' '.join(sorted(kinds))} "
              f"| {' '.join(sorted(inputs)) or '-'} | {' '.join(sorted(receivers))} "
              f"| {receiver_depth} | {'exception' if listed else 'NOT LISTED'} |")
    for key in sorted(set(exceptions) - set(found)):
        failed += 1
        print(f"| {key[0]} | {key[1]} | 0 | - | - | - | - | - | STALE EXCEPTION |")
    print(f"boundary: {len(found)} unit outputs not driven by a flip-flop, "
          f"{len(found) - sum(key in exceptions for key in found)} not listed, "
          f"{len(set(exceptions) - set(found))} stale exceptions")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
