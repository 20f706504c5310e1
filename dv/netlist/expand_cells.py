#!/usr/bin/env python3
# =============================================================================
# expand_cells.py : netlist with every cell written as its function
# =============================================================================

import re
import sys

TOKEN = re.compile(r"\d+'[bhdo][0-9a-fA-FxzXZ_]+|[A-Za-z_][A-Za-z0-9_$]*|\s+|.")
INSTANCE = re.compile(r"^  (\\\S+ |\S+) (\\\S+ |\S+) \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")


# ---- Cell models -------------------------------------------------------------

class Cell:
    """One cell model reduced to an expression per output and per state bit."""

    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.regs = []
        self.assigns = {}
        self.clocked = {}
        self.unsupported = None
        self.output_terms = {}
        self.next_terms = {}

    def collapse(self, text, depth=0):
        if depth > 64:
            raise ValueError(f"{self.name}: assignments do not resolve")
        terms = []
        for token in TOKEN.findall(text):
            if token in self.inputs:
                terms.append(("pin", token))
            elif token in self.regs:
                terms.append(("reg", token))
            elif token in self.assigns:
                terms.append(("text", "("))
                terms.extend(self.collapse(self.assigns[token], depth + 1))
                terms.append(("text", ")"))
            elif re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", token):
                raise ValueError(f"{self.name}: {token} is neither a pin nor driven")
            else:
                terms.append(("text", token))
        return terms

    def finish(self):
        if self.unsupported:
            return
        if set(self.regs) != set(self.clocked):
            self.unsupported = "a state bit without a single clocked assignment"
            return
        try:
            for output in self.outputs:
                if output not in self.assigns:
                    raise ValueError(f"output {output} is not assigned")
                self.output_terms[output] = self.collapse(self.assigns[output])
            for reg, (clock, text) in self.clocked.items():
                self.next_terms[reg] = (clock, self.collapse(text))
        except ValueError as error:
            self.unsupported = str(error)


def read_cells(path):
    cells = {}
    cell = None
    lines = open(path).read().splitlines()
    index = 0
    while index < len(lines):
        line = lines[index].strip()
        index += 1
        if not line or line.startswith("//") or line.startswith("/*"):
            continue
        if line.startswith("module "):
            cell = Cell(re.match(r"module\s+(\S+?)\s*\(", line).group(1))
            continue
        if line == "endmodule":
            cell.finish()
            cells[cell.name] = cell
            cell = None
            continue
        if cell is None:
            continue
        declaration = re.fullmatch(r"(input|output|wire|reg) (\w+);", line)
        assign = re.fullmatch(r"assign (\w+) = (.*);", line)
        clocked = re.fullmatch(r"always @\(posedge (\w+)\)", line)
        if declaration:
            kind, name = declaration.groups()
            if kind == "input":
                cell.inputs.append(name)
            elif kind == "output":
                cell.outputs.append(name)
            elif kind == "reg":
                cell.regs.append(name)
        elif assign:
            cell.assigns[assign.group(1)] = assign.group(2)
        elif clocked and index < len(lines):
            update = re.fullmatch(r"(\w+) <= (.*);", lines[index].strip())
            index += 1
            if not update or clocked.group(1) not in cell.inputs:
                cell.unsupported = "a clocked block other than one plain update"
            else:
                cell.clocked[update.group(1)] = (clocked.group(1), update.group(2))
        else:
            cell.unsupported = f"unsupported line '{line}'"
    return cells


# ---- Netlist -----------------------------------------------------------------

def render(terms, pins, state):
    text = []
    for kind, value in terms:
        if kind == "pin":
            text.append(f"({pins[value]})")
        elif kind == "reg":
            text.append(state[value])
        else:
            text.append(value)
    return "".join(text)


def expand(cell, instance, pins, out, where):
    missing = [name for name in cell.inputs if name not in pins]
    if missing:
        raise ValueError(f"{where}: {cell.name} {instance} leaves {', '.join(missing)} open")
    base = instance[1:].rstrip() if instance.startswith("\\") else instance
    state = {reg: f"\\{base}.{reg} " for reg in cell.regs}
    for reg, (clock, terms) in cell.next_terms.items():
        out.write(f"  reg {state[reg]};\n")
        out.write(f"  always @(posedge {pins[clock]})\n")
        out.write(f"    {state[reg]} <= {render(terms, pins, state)};\n")
    for output, terms in cell.output_terms.items():
        net = pins.get(output, "")
        if net:
            out.write(f"  assign {net} = {render(terms, pins, state)};\n")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: expand_cells.py <cells.v> <netlist.v> <output.v>")
    cells_path, netlist_path, output_path = sys.argv[1:]
    cells = read_cells(cells_path)
    counts = {}

    with open(netlist_path) as netlist, open(output_path, "w") as out:
        out.write(f"// Generated by dv/netlist/expand_cells.py from {netlist_path}\n")
        out.write(f"// with the cell models of {cells_path}, do not edit\n")
        attributes = []
        number = 0
        for line in netlist:
            number += 1
            if line.startswith("  (*"):
                attributes.append(line)
                continue
            instance = INSTANCE.match(line)
            name = instance.group(1).rstrip() if instance else ""
            if instance and name in cells:
                cell = cells[name]
                where = f"{netlist_path}:{number}"
                if cell.unsupported:
                    sys.exit(f"expand_cells: {where}: no model for {name}, {cell.unsupported}")
                pins = {}
                for pin_line in netlist:
                    number += 1
                    if pin_line.strip() == ");":
                        break
                    pin = PIN.match(pin_line)
                    if not pin:
                        sys.exit(f"expand_cells: {netlist_path}:{number}: pin not understood")
                    pins[pin.group(1)] = pin.group(2)
                try:
                    expand(cell, instance.group(2), pins, out, where)
                except ValueError as error:
                    sys.exit(f"expand_cells: {error}")
                counts[name] = counts.get(name, 0) + 1
                attributes = []
                continue
            out.writelines(attributes)
            attributes = []
            out.write(line)

    total = sum(counts.values())
    print(f"expand_cells: {total} cells of {len(counts)} types written as functions in {output_path}")


if __name__ == "__main__":
    main()
