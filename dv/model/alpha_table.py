#!/usr/bin/env python3
# =============================================================================
# alpha_table.py : rest-point tables from the alpha-model logs
# =============================================================================

import math
import re
import sys

PROFILES = ("short", "long", "jittery")

# Row kinds of alpha_model and the number of fields after the profile name
ROWS = {
    "alpha_row": 7,
    "fine_row": 7,
    "phase_row": 7,
    "rest_row": 7,
    "phase_fine_row": 2,
    "dither_row": 5,
    "ber_at_row": 3,
    "summary": 11,
}
HEADERS = ("alpha_curve", "alpha_fine", "phase_curve", "rest_curve", "phase_fine", "dither",
           "ber_at")
SUMMARY = ("alpha_ber", "alpha_mse_lane", "alpha_mse_free", "alpha_lms_gradient",
           "alpha_lms_error_sign", "gap", "alpha_low_0.125", "alpha_low_0.5", "alpha_low_2",
           "phase_best_held", "phase_joint_mse")

WIDTH_RE = re.compile(
    r"^width +(\d+) jitter (on|off) +track_shift (-?\d+) +lock +(\d+) +alpha ([0-9.]+) +L (\d+) +"
    r"phase ([-+0-9.]+) UI +phase_rms ([0-9.]+) UI +sj_fit ([0-9.]+) UI at +([-+0-9.]+) deg +"
    r"BER ([0-9.e+-]+) \((\d+) bits\)$")
TAPS_RE = re.compile(r"^taps +(\d+) jitter (on|off) +track_shift (-?\d+) +((?: -?\d+){32})$")


def fail(message):
    print(f"alpha-model: FAILED, {message}")
    sys.exit(1)


def number(text, where):
    if text == "none":
        return math.nan
    try:
        return float(text)
    except ValueError:
        fail(f"{where}: '{text}' is not a number")


# -----------------------------------------------------------------------------
# Profile logs
# -----------------------------------------------------------------------------
def read_profile(path, expected):
    data = {kind: [] for kind in ROWS}
    data["point"] = None
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for count, line in enumerate(lines, 1):
        where = f"{path}:{count}"
        fields = line.split()
        if not fields:
            fail(f"{where}: empty line")
        kind = fields[0]
        if kind == "profile" and len(fields) == 7 and fields[3] == "snr_db":
            data["point"] = (fields[2], number(fields[4], where), number(fields[6], where))
        elif kind in HEADERS and len(fields) > 3 and fields[2] == "columns":
            pass
        elif kind == "summary_columns" and tuple(fields[1:]) == SUMMARY:
            pass
        elif kind in ROWS:
            if len(fields) < 2 or fields[1] != expected:
                fail(f"{where}: row for another profile")
            values = fields[2:]
            if len(values) != ROWS[kind]:
                fail(f"{where}: {kind} has {len(values)} fields, {ROWS[kind]} expected")
            if kind == "ber_at_row":
                data[kind].append((values[0], number(values[1], where), number(values[2], where)))
            else:
                data[kind].append([number(value, where) for value in values])
        else:
            fail(f"{where}: line not understood: {line}")
    if data["point"] is None or data["point"][0] != expected:
        fail(f"{path}: no profile line for {expected}")
    for kind in ROWS:
        if not data[kind]:
            fail(f"{path}: no {kind} lines")
    if len(data["summary"]) != 1:
        fail(f"{path}: {len(data['summary'])} summary lines")
    return data


# -----------------------------------------------------------------------------
# Width log
# -----------------------------------------------------------------------------
def read_width(path):
    runs = []
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for count, line in enumerate(lines, 1):
        match = WIDTH_RE.match(line)
        if match:
            runs.append({"width": int(match[1]), "jitter": match[2], "shift": int(match[3]),
                         "alpha": float(match[5]), "phase": float(match[7]),
                         "rms": float(match[8]), "sj": float(match[9]), "ber": float(match[11]),
                         "taps": None})
            continue
        match = TAPS_RE.match(line)
        if match and runs and runs[-1]["taps"] is None:
            runs[-1]["taps"] = match[4].split()
            continue
        fail(f"{path}:{count}: line not understood: {line}")
    if not runs or any(run["taps"] is None for run in runs):
        fail(f"{path}: no complete width run")
    return runs


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
def show(value, form):
    width = int(re.match(r"[+]?(\d*)", form)[1] or 0)
    return format("none", f">{width}") if math.isnan(value) else format(value, form)


def print_profile(name, data):
    _, snr, alpha_point = data["point"]
    summary = dict(zip(SUMMARY, data["summary"][0][:len(SUMMARY)]))
    print(f"\n{name} at {snr:.2f} dB, design alpha {alpha_point:.4f}")

    print(f"  {'alpha rest point':<28} {'alpha':>7} {'BER':>10}")
    labels = {"ber": "lowest BER (parabola)", "mse_lane": "minimum MSE, lane taps",
              "lms_gradient": "sign LMS, gradient rule", "lms_error_sign": "sign LMS, error-sign rule",
              "dither_0.125": "dither, margin 0.125 L^2", "dither_0.5": "dither, margin 0.5 L^2"}
    for criterion, alpha, ber in data["ber_at_row"]:
        print(f"  {labels.get(criterion, criterion):<28} {alpha:7.4f} {ber:10.3e}")
    print(f"  gap, lowest BER minus minimum MSE: {summary['gap']:+.4f}")

    print(f"  {'alpha':>7} {'BER':>10}   {'phase UI':>8} {'BER held':>10} {'BER free':>10}")
    alpha_rows = [row for row in data["alpha_row"] if abs(row[0] * 16 - round(row[0] * 16)) < 1e-6]
    phase_rows = [row for row in data["phase_row"] if abs(row[0] * 16 - round(row[0] * 16)) < 1e-6]
    for index in range(max(len(alpha_rows), len(phase_rows))):
        left = f"{alpha_rows[index][0]:7.4f} {alpha_rows[index][1]:10.3e}" if index < len(alpha_rows) else " " * 18
        right = ""
        if index < len(phase_rows):
            row = phase_rows[index]
            right = f"{row[0]:+8.4f} {row[2]:10.3e} {row[1]:10.3e}"
        print(f"  {left}   {right}")

    print(f"  {'alpha':>7} {'MM target':>10} {'MM table':>10} {'MM plain':>10} "
          f"{'BER target':>10} {'BER table':>10}")
    for row in data["rest_row"]:
        print(f"  {row[0]:7.4f} {show(row[1], '+10.4f')} {show(row[2], '+10.4f')} "
              f"{show(row[3], '+10.4f')} {show(row[4], '10.3e')} {show(row[5], '10.3e')}")
    print(f"  lowest-BER phase of the held FFE {summary['phase_best_held']:+.4f} UI, "
          f"joint MSE and MM-target rest {show(summary['phase_joint_mse'], '+.4f')} UI")


def main():
    if len(sys.argv) != 2:
        print("usage: alpha_table.py folder")
        sys.exit(2)
    folder = sys.argv[1]
    profiles = {}
    for index, name in enumerate(PROFILES):
        profiles[name] = read_profile(f"{folder}/profile_{index}.log", name)
    runs = read_width(f"{folder}/width.log")

    for name in PROFILES:
        print_profile(name, profiles[name])

    print("\nlong profile, bit-true own loops, 120,000 cycles after lock, 4e6 bits")
    print(f"  {'width':>5} {'SJ':>4} {'track':>5} {'alpha':>7} {'phase UI':>8} {'rms UI':>7} "
          f"{'SJ fit UI':>9} {'BER':>10}  taps 5..12")
    for run in runs:
        print(f"  {run['width']:5d} {run['jitter']:>4} {run['shift']:5d} {run['alpha']:7.4f} "
              f"{run['phase']:+8.4f} {run['rms']:7.4f} {run['sj']:9.4f} {run['ber']:10.3e}  "
              f"{' '.join(run['taps'][5:13])}")


if __name__ == "__main__":
    main()
