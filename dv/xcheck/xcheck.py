#!/usr/bin/env python3
# =============================================================================
# xcheck.py : netlist reset check from unknown values in Icarus
# =============================================================================

import argparse
import os
import re
import resource
import subprocess
import sys
import time

RESETS = ("rst_n", "presetn")
CLOCK = "clk"
FLOP_RE = re.compile(r"^(DFF|SDF)\w*_ASAP7_75t_[RLS]+$")
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "module", "endmodule", "supply0", "supply1"}
TABLE_HEAD = ("| unit | size | cells | flops | cycles in reset | window | outputs checked | "
              "result | first X | outputs that change | time (s) | memory (MB) |")


def fail(message):
    print(f"xcheck: {message}")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
def strip_name(name):
    return name[1:] if name.startswith("\\") else name


def read_netlist(path):
    """Ports and instances of every module of a Yosys netlist."""
    modules = {}
    module = None
    in_header = False
    statement = ""
    with open(path, encoding="utf-8", errors="surrogateescape") as netlist:
        for line in netlist:
            text = line.strip()
            if not text or text.startswith("//") or text.startswith("(*"):
                continue
            if module is None:
                found = re.match(r"module\s+(\S+?)\s*\(", text)
                if found:
                    module = {"ports": [], "instances": []}
                    modules[strip_name(found.group(1))] = module
                    in_header = not text.endswith(";")
                continue
            if in_header:
                in_header = not text.endswith(";")
                continue
            if text.startswith("endmodule"):
                module = None
                statement = ""
                continue
            statement += " " + text
            if not text.endswith(";"):
                continue
            words = statement.split()
            statement = ""
            if words[0] in ("input", "output", "inout"):
                found = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;",
                                 " ".join(words))
                if not found:
                    fail(f"unparsed port declaration in {path}: {' '.join(words)}")
                direction, msb, lsb, name = found.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                module["ports"].append((direction, strip_name(name), width))
            elif words[0] not in KEYWORDS and len(words) >= 2:
                name = words[1]
                if name.startswith("\\"):
                    instance = name
                else:
                    instance = name.split("(")[0]
                module["instances"].append((strip_name(words[0]), instance))
    return modules


def count_cells(modules, top):
    """Leaf cells and flops under top, each instance of a module counted."""
    totals = {}

    def visit(name):
        if name in totals:
            return totals[name]
        cells = flops = 0
        for kind, _ in modules[name]["instances"]:
            if kind in modules:
                sub_cells, sub_flops = visit(kind)
                cells += sub_cells
                flops += sub_flops
            else:
                cells += 1
                flops += 1 if FLOP_RE.match(kind) else 0
        totals[name] = (cells, flops)
        return totals[name]

    return visit(top)


def flop_paths(modules, top):
    """Hierarchical reference to the QN or Q pin of every flop under top."""
    paths = []

    def reference(instance):
        if instance.startswith("\\"):
            return instance + " "
        return instance

    def visit(name, prefix):
        for kind, instance in modules[name]["instances"]:
            if kind in modules:
                visit(kind, prefix + reference(instance) + ".")
            elif FLOP_RE.match(kind):
                pin = "Q" if re.match(r"^DFF[HL]Qx", kind) else "QN"
                paths.append((prefix + reference(instance) + "." + pin,
                              (prefix + instance).replace("\\", "").replace(" ", "")))

    visit(top, "u_dut.")
    return paths


# -----------------------------------------------------------------------------
# Control outputs
# -----------------------------------------------------------------------------
def read_controls(path, top):
    """Entry of one wrapper: names, name:topN, * and -name, and input=value."""
    with open(path, encoding="utf-8") as controls:
        for line in controls:
            words = line.split("#")[0].split()
            if words and words[0] == top:
                return words[1:]
    fail(f"{top} is not listed in {path}")
    return []


def select_outputs(words, ports):
    outputs = {name: width for direction, name, width in ports if direction == "output"}
    chosen = []
    if words == ["-"]:
        return chosen
    excluded = {word[1:] for word in words if word.startswith("-")}
    for word in words:
        if word.startswith("-") or "=" in word:
            continue
        if word == "*":
            chosen += [(name, width - 1, 0) for name, width in outputs.items() if name not in excluded]
            continue
        name, _, part = word.partition(":")
        if name not in outputs:
            fail(f"control output {name} is not a port of the netlist")
        width = outputs[name]
        if part:
            found = re.fullmatch(r"top(\d+)", part)
            if not found or int(found.group(1)) > width:
                fail(f"bad bit selection {word}")
            chosen.append((name, width - 1, width - int(found.group(1))))
        else:
            chosen.append((name, width - 1, 0))
    for name in excluded:
        if name not in outputs:
            fail(f"excluded output {name} is not a port of the netlist")
    return chosen


def select_reset_values(words, ports):
    """Inputs that hold a given value while the resets are low."""
    inputs = {name: width for direction, name, width in ports if direction == "input"}
    values = {}
    for word in words:
        if "=" not in word:
            continue
        name, _, value = word.partition("=")
        if name not in inputs or name == CLOCK or name in RESETS:
            fail(f"reset value for {name}, which is not a data input of the netlist")
        if not re.fullmatch(r"\d+", value):
            fail(f"bad reset value {word}")
        values[name] = (inputs[name], int(value))
    return values


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
def write_testbench(path, top, ports, controls, reset_values, flops, args):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    resets = [name for name, _ in inputs if name in RESETS]
    data_outputs = [(name, width) for name, width in outputs
                    if not any(name == control[0] for control in controls)]
    lines = []
    emit = lines.append

    emit("`timescale 1ns/10ps")
    emit("module tb_xcheck;")
    emit("")
    emit(f"  localparam integer RESET_CYCLES = {args.reset};")
    emit(f"  localparam integer WINDOW       = {args.window};")
    emit("")
    for name, width in inputs:
        emit(f"  reg  [{width - 1}:0] {name};")
    for name, width in outputs:
        emit(f"  wire [{width - 1}:0] {name};")
    emit("")
    emit("  integer seed;")
    emit("  integer slow;")
    emit("  integer cycle;")
    emit("  integer failures;")
    for index in range(len(controls)):
        emit(f"  integer first_x_{index};")
        emit(f"  integer x_cycles_{index};")
        emit(f"  integer changes_{index};")
        emit(f"  reg [{controls[index][1] - controls[index][2]}:0] last_{index};")
    emit("")

    emit(f"  {top} u_dut (")
    emit(",\n".join(f"      .{name}({name})" for _, name, _ in ports))
    emit("  );")
    emit("")

    # Stimulus
    emit("  task drive_inputs;")
    emit("    input integer every;")
    emit("    begin")
    for name, width in inputs:
        if name == CLOCK or name in resets:
            continue
        words = (width + 31) // 32
        draws = ", ".join("$random(seed)" for _ in range(words))
        emit(f"      if (every || !slow || $unsigned($random(seed)) % {args.slow_odds} == 0) {name} = {{{draws}}};")
    emit("    end")
    emit("  endtask")
    emit("")

    emit("  task hold_reset_values;")
    emit("    begin")
    for name, (width, value) in reset_values.items():
        emit(f"      {name} = {width}'d{value};")
    emit("    end")
    emit("  endtask")
    emit("")

    emit("  task check_controls;")
    emit("    begin")
    for index, (name, msb, lsb) in enumerate(controls):
        emit(f"      if (^{name}[{msb}:{lsb}] === 1'bx) begin")
        emit(f"        x_cycles_{index} = x_cycles_{index} + 1;")
        emit(f"        if (first_x_{index} < 0) begin")
        emit(f"          first_x_{index} = cycle;")
        emit(f"          $display(\"X at cycle %0d: {name}[{msb}:{lsb}] = %b\", cycle, {name}[{msb}:{lsb}]);")
        emit("        end")
        emit("      end")
        emit(f"      if (cycle > 0 && {name}[{msb}:{lsb}] !== last_{index}) changes_{index} = changes_{index} + 1;")
        emit(f"      last_{index} = {name}[{msb}:{lsb}];")
    emit("    end")
    emit("  endtask")
    emit("")

    emit("  task report_flops;")
    emit("    input integer at;")
    emit("    begin")
    for reference, name in flops:
        emit(f"      if ({reference} !== 1'b0 && {reference} !== 1'b1) "
             f"$display(\"flop X at cycle %0d: {name}\", at);")
    emit("    end")
    emit("  endtask")
    emit("")

    emit("  initial begin")
    emit(f"    seed = {args.seed};")
    emit("    slow = $test$plusargs(\"slow\");")
    emit("    failures = 0;")
    for index in range(len(controls)):
        emit(f"    first_x_{index} = -1;")
        emit(f"    x_cycles_{index} = 0;")
        emit(f"    changes_{index} = 0;")
    for name in resets:
        emit(f"    {name} = 1'b0;")
    emit(f"    {CLOCK} = 1'b0;")
    emit("    drive_inputs(1);")
    emit("    hold_reset_values;")
    emit("")
    emit("    // Reset edges")
    emit("    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin")
    emit("      #1;")
    emit(f"      {CLOCK} = 1'b1;")
    emit("      #0.5;")
    emit("      drive_inputs(0);")
    emit("      if (cycle < RESET_CYCLES - 1) hold_reset_values;")
    emit("      if (cycle == RESET_CYCLES - 1) begin")
    for name in resets:
        emit(f"        {name} = 1'b1;")
    emit("      end")
    emit("      #0.5;")
    emit(f"      {CLOCK} = 1'b0;")
    emit("    end")
    emit("")
    emit("    // Window from the release, sampled ahead of every rising edge")
    emit("    for (cycle = 0; cycle < WINDOW; cycle = cycle + 1) begin")
    emit("      #0.5;")
    emit("      check_controls;")
    if flops:
        emit("      if (cycle == 0) report_flops(cycle);")
    emit("      #0.5;")
    emit(f"      {CLOCK} = 1'b1;")
    emit("      #0.5;")
    emit("      drive_inputs(0);")
    emit("      #0.5;")
    emit(f"      {CLOCK} = 1'b0;")
    emit("    end")
    emit("")
    if flops:
        emit("    report_flops(WINDOW);")
    for index, (name, msb, lsb) in enumerate(controls):
        emit(f"    $display(\"XCHECK output {name}[{msb}:{lsb}] first_x %0d x_cycles %0d changes %0d\", "
             f"first_x_{index}, x_cycles_{index}, changes_{index});")
        emit(f"    if (x_cycles_{index} != 0) failures = failures + 1;")
    for name, width in data_outputs:
        emit(f"    $display(\"XCHECK data {name} x_bits %0d of {width}\", count_x_{name}({name}));")
    emit("    $display(\"XCHECK RESULT %s\", failures == 0 ? \"PASS\" : \"FAIL\");")
    emit("    $finish;")
    emit("  end")
    emit("")

    for name, width in data_outputs:
        emit(f"  function integer count_x_{name};")
        emit(f"    input [{width - 1}:0] value;")
        emit("    integer bit_index;")
        emit("    begin")
        emit(f"      count_x_{name} = 0;")
        emit(f"      for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1)")
        emit(f"        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) "
             f"count_x_{name} = count_x_{name} + 1;")
        emit("    end")
        emit("  endfunction")
        emit("")

    emit("endmodule")
    with open(path, "w", encoding="utf-8") as testbench:
        testbench.write("\n".join(lines) + "\n")
    return resets


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def run_limited(command, log_path, args):
    """Run under the memory and time limits, return (status, seconds, peak MB)."""
    limit = int(args.mem_gb * 1024 ** 3)

    def set_limit():
        resource.setrlimit(resource.RLIMIT_AS, (limit, limit))

    usage_path = log_path + ".usage"
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            status = subprocess.run(["/usr/bin/time", "-f", "%e %M", "-o", usage_path] + command,
                                    stdout=log, stderr=subprocess.STDOUT, preexec_fn=set_limit,
                                    timeout=args.timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            status = "timeout"
    seconds = time.time() - start
    peak = 0.0
    if os.path.exists(usage_path):
        with open(usage_path, encoding="utf-8") as usage:
            fields = usage.read().split()
        if len(fields) >= 2 and fields[-1].isdigit():
            peak = int(fields[-1]) / 1024
    return status, seconds, peak


def write_row(args, text):
    with open(os.path.join(args.work, "row.md"), "w", encoding="utf-8") as row:
        row.write(text + "\n")
    print(text)


def check(args):
    os.makedirs(args.work, exist_ok=True)
    if not os.path.exists(args.netlist):
        write_row(args, f"| {args.unit} | {args.size} | - | - | - | - | - | no netlist | - | - | - | - |")
        fail(f"{args.unit}: no netlist {args.netlist}")
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        fail(f"{args.unit}: module {args.top} is not in {args.netlist}")
    ports = modules[args.top]["ports"]
    cells, flop_count = count_cells(modules, args.top)
    words = read_controls(args.controls, args.top)
    controls = select_outputs(words, ports)
    reset_values = select_reset_values(words, ports)
    names = " ".join(f"{name}[{msb}:{lsb}]" if msb != lsb or msb != 0 else name
                     for name, msb, lsb in controls)
    if not controls:
        write_row(args, f"| {args.unit} | {args.size} | {cells} | {flop_count} | - | - | none | "
                        f"no control output | - | - | - | - |")
        return 0

    flops = [] if args.no_flops else flop_paths(modules, args.top)
    testbench = os.path.join(args.work, "tb_xcheck.v")
    resets = write_testbench(testbench, args.top, ports, controls, reset_values, flops, args)
    if not resets:
        fail(f"{args.unit}: {args.top} has no reset input")

    # The testbench goes first, so its timescale also covers the netlist.
    undefined = [path for path in args.models.split()
                 if not any(name in modules for name in module_names(path))]
    image = os.path.join(args.work, "sim.vvp")
    compile_command = ["iverilog", "-g2012", "-s", "tb_xcheck", "-o", image, testbench,
                       args.netlist] + args.cells.split() + undefined
    status, compile_seconds, compile_peak = run_limited(compile_command,
                                                       os.path.join(args.work, "compile.log"), args)
    if status != 0:
        write_row(args, f"| {args.unit} | {args.size} | {cells} | {flop_count} | {args.reset} | "
                        f"{args.window} | {names} | compile FAILED ({status}) | - | - | "
                        f"{compile_seconds:.0f} | {compile_peak:.0f} |")
        fail(f"{args.unit}: iverilog failed ({status}), log {args.work}/compile.log")

    # One run per stimulus, every input redrawn in every cycle or at random
    seconds = compile_seconds
    peak = compile_peak
    results = []
    firsts = []
    moves = []
    for stimulus in args.stimulus.split():
        log = os.path.join(args.work, f"sim_{stimulus}.log")
        command = ["vvp", "-n", image] + (["+slow"] if stimulus == "slow" else [])
        status, run_seconds, run_peak = run_limited(command, log, args)
        seconds += run_seconds
        peak = max(peak, run_peak)
        result, first, moved = read_result(log, controls)
        if status != 0 and result == "PASS":
            result = f"simulation FAILED ({status})"
        results.append(result if result == "PASS" else f"{result} ({stimulus})")
        if first != "-":
            firsts.append(f"{first} ({stimulus})")
        moves.append(f"{moved} ({stimulus})")
    result = "PASS" if all(text == "PASS" for text in results) else \
        ", ".join(text for text in results if text != "PASS")
    write_row(args, f"| {args.unit} | {args.size} | {cells} | {flop_count} | {args.reset} | "
                    f"{args.window} | {names} | {result} | {', '.join(firsts) or '-'} | "
                    f"{', '.join(moves)} | {seconds:.0f} | {peak:.0f} |")
    return 0 if result == "PASS" else 1


def module_names(path):
    with open(path, encoding="utf-8") as source:
        return re.findall(r"^\s*module\s+(\w+)", source.read(), re.M)


def read_result(path, controls):
    """PASS or FAIL from the simulation log, the first X and the outputs that moved."""
    result = "no result line"
    first = "-"
    outputs = 0
    moved = 0
    earliest = None
    with open(path, encoding="utf-8", errors="surrogateescape") as log:
        for line in log:
            found = re.match(r"XCHECK RESULT (PASS|FAIL)", line)
            if found:
                result = found.group(1)
            found = re.match(r"XCHECK output (\S+) first_x (-?\d+) x_cycles (\d+) changes (\d+)", line)
            if found:
                outputs += 1
                moved += 1 if int(found.group(4)) > 0 else 0
                cycle = int(found.group(2))
                if cycle >= 0 and (earliest is None or cycle < earliest):
                    earliest = cycle
                    first = f"{found.group(1)} at {cycle}"
    if result == "PASS" and outputs != len(controls):
        result = f"{outputs} of {len(controls)} outputs reported"
    return result, first, f"{moved} of {outputs}"


def table(rows):
    print(TABLE_HEAD)
    print("|" + "---|" * (TABLE_HEAD.count("|") - 1))
    status = 0
    for path in rows:
        if not os.path.exists(path):
            print(f"| {os.path.basename(os.path.dirname(path))} | - | - | - | - | - | - | no result | - | - | - | - |")
            status = 1
            continue
        with open(path, encoding="utf-8") as row:
            text = row.read().strip()
        print(text)
        fields = [field.strip() for field in text.split("|")]
        if len(fields) < 9 or fields[8] not in ("PASS", "no control output"):
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", nargs="*")
    parser.add_argument("--unit")
    parser.add_argument("--top")
    parser.add_argument("--size", default="")
    parser.add_argument("--netlist")
    parser.add_argument("--work")
    parser.add_argument("--controls")
    parser.add_argument("--cells", default="")
    parser.add_argument("--models", default="")
    parser.add_argument("--reset", type=int, default=16)
    parser.add_argument("--window", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mem-gb", type=float, default=10)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--no-flops", action="store_true")
    parser.add_argument("--stimulus", default="toggle slow")
    parser.add_argument("--slow-odds", type=int, default=32)
    args = parser.parse_args()
    if args.table is not None:
        return table(args.table)
    for name in ("unit", "top", "netlist", "work", "controls"):
        if getattr(args, name) is None:
            fail(f"--{name.replace('_', '-')} is required")
    if not args.cells.split():
        fail("no cell models given")
    for path in args.cells.split() + args.models.split():
        if not os.path.exists(path):
            fail(f"missing model {path}")
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
