#!/usr/bin/env python3
# =============================================================================
# boundary_timing.py : slack table of the unit boundary exceptions
# =============================================================================

import re
import sys

PERIOD = 2080.0
MARGIN = 0.10 * PERIOD
BLOCK_INPUT_DELAY = 0.20 * PERIOD
KNOWN = re.compile(r"Known miss, worst slack (-?[0-9]+) ps")


def figure(text):
    return None if text == "none" else float(text)


def read_exceptions(path):
    exceptions = {}
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            instance, port, reason = text.split(None, 2)
            match = KNOWN.search(reason)
            exceptions[(instance, port)] = float(match.group(1)) if match else None
    return exceptions


def read_paths(path):
    bits = {}
    missing = []
    block = []
    done = None
    errors = []
    with open(path) as handle:
        for line_number, line in enumerate(handle, 1):
            fields = line.rstrip("\n").split("\t")
            try:
                if fields[0] == "bit" and len(fields) == 9:
                    _, instance, port, pin, slack, arrival, start, end, reaches = fields
                    bits.setdefault((instance, port), []).append(
                        (pin, figure(slack), figure(arrival), start, end, reaches == "block"))
                elif fields[0] == "missing" and len(fields) == 3:
                    missing.append((fields[1], fields[2]))
                elif fields[0] == "block" and len(fields) == 3:
                    block.append((fields[1], figure(fields[2])))
                elif fields[0] == "done" and len(fields) == 2:
                    done = int(fields[1])
                else:
                    errors.append(f"{path}:{line_number}: unparsed line: {line.rstrip()}")
            except ValueError:
                errors.append(f"{path}:{line_number}: unparsed line: {line.rstrip()}")
    return bits, missing, block, done, errors


def ps(value):
    return "-" if value is None else f"{value:+.0f}"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: boundary_timing.py PATHS EXCEPTIONS")
    exceptions = read_exceptions(sys.argv[2])
    bits, missing, block, done, errors = read_paths(sys.argv[1])
    failed = len(errors)
    for error in errors:
        print(error)
    if done != len(exceptions):
        print(f"boundary-timing: STA read {done} exceptions of {len(exceptions)}")
        failed += 1

    # ---- One row per exception ----------------------------------------------

    print("| instance | port | bits | untimed bits | worst slack (ps) | arrival at port (ps) "
          "| start | end | status |")
    print("|---|---|---|---|---|---|---|---|---|")
    rows = []
    for key, known in exceptions.items():
        instance, port = key
        if key in missing or key not in bits:
            print(f"| {instance} | {port} | 0 | - | - | - | - | - | MISSING FROM NETLIST |")
            failed += 1
            continue
        timed = [bit for bit in bits[key] if bit[1] is not None]
        arrivals = [bit[2] for bit in bits[key] if bit[2] is not None]
        arrival = max(arrivals) if arrivals else None
        reaches = any(bit[5] for bit in bits[key])
        if not timed:
            status = "no timed path" + (", reaches the MLSE block" if reaches else "")
            failed += not reaches
            print(f"| {instance} | {port} | {len(bits[key])} | {len(bits[key])} | - "
                  f"| {ps(arrival)} | - | - | {status} |")
            continue
        worst = min(timed, key=lambda bit: bit[1])
        slack = worst[1]
        if slack < 0:
            status = "NEGATIVE SLACK" + (", a listed miss" if known is not None else "")
            failed += 1
        elif slack < MARGIN and known is None:
            status = "BELOW 10 % MARGIN"
            failed += 1
        elif slack < MARGIN and slack < known:
            status = f"BELOW ITS LISTED {known:+.0f} ps"
            failed += 1
        elif slack < MARGIN:
            status = "known miss"
        else:
            status = "ok" + (", listed as a miss" if known is not None else "")
        if reaches:
            status += ", also reaches the MLSE block"
        rows.append((slack, instance, port, worst[3], worst[4]))
        print(f"| {instance} | {port} | {len(bits[key])} | {len(bits[key]) - len(timed)} "
              f"| {ps(slack)} | {ps(arrival)} | {worst[3]} | {worst[4]} | {status} |")

    # ---- MLSE block inputs --------------------------------------------------

    # Paths that end inside the block past its input registers are timed by
    # make synth-mlse, which sets 416 ps at the MLSE inputs, so every input in
    # their cone must arrive by then.
    late = [(pin, arrival) for pin, arrival in block if arrival is not None]
    if not block:
        print("MLSE inputs reaching the block past its input registers: none")
    elif late:
        pin, arrival = max(late, key=lambda item: item[1])
        verdict = "within" if arrival <= BLOCK_INPUT_DELAY else "LATER THAN"
        failed += arrival > BLOCK_INPUT_DELAY
        print(f"MLSE inputs reaching the block past its input registers: {len(block)}, "
              f"latest {arrival:.0f} ps at {pin}, {verdict} the {BLOCK_INPUT_DELAY:.0f} ps "
              f"of make synth-mlse")

    # ---- Summary ------------------------------------------------------------

    rows.sort()
    for slack, instance, port, start, end in rows[:5]:
        print(f"worst: {slack:+.0f} ps {instance} {port}, {start} to {end}")
    count = sum(len(value) for value in bits.values())
    worst = f"{rows[0][0]:+.0f} ps" if rows else "-"
    below = sum(slack < MARGIN for slack, *_ in rows)
    print(f"boundary-timing: {len(exceptions)} exceptions, {count} bits, worst slack {worst}, "
          f"{below} below {MARGIN:.0f} ps, {failed} failures")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
