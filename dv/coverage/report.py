#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover point figures per unit
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict

LIMIT = 90.0
ARMS = {"if", "else", "elsif", "case"}
BRANCH_ARMS = {"if", "else", "cond_then", "cond_else"}
LINE_KINDS = ARMS | {"block"}


def fail(message):
    print(f"coverage: FAILED, {message}")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Data file
# -----------------------------------------------------------------------------
def read_points(path):
    points = defaultdict(int)
    with open(path, encoding="utf-8", errors="surrogateescape") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                fail(f"{path}:{number} not parsed: {text[:80]}")
            fields = dict(re.findall("\x01([^\x02]*)\x02([^\x01]*)", match.group(1)))
            missing = {"f", "l", "n", "t", "o"} - fields.keys()
            if missing:
                fail(f"{path}:{number} has no {', '.join(sorted(missing))}")
            key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
            points[key] += int(match.group(2))
    return points


def unit_of(path):
    match = re.search(r"(?:^|/)(rtl/([^/]+)/[^/]+)$", path)
    if match:
        return match.group(2), match.group(1)
    if re.search(r"(?:^|/)dv/", path):
        return "dv", path
    return None, path


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in re.split(r"\s+\|\s+", text.strip())]
            if len(fields) != 4 or not all(fields):
                fail(f"{path}:{number} needs file | arm | pattern | reason")
            file, arm, pattern, reason = fields
            try:
                regex = re.compile(pattern)
            except re.error as error:
                fail(f"{path}:{number} bad pattern: {error}")
            rules.append({"at": f"{path}:{number}", "file": file, "arm": arm, "regex": regex,
                          "reason": reason, "used": 0})
    return rules


def source_line(root, file, line, cache={}):
    if file not in cache:
        try:
            with open(f"{root}/{file}", encoding="utf-8") as source:
                cache[file] = source.read().split("\n")
        except OSError:
            fail(f"source {file} not found")
    lines = cache[file]
    return lines[line - 1] if 0 < line <= len(lines) else ""


# -----------------------------------------------------------------------------
# Cover points of the test plan
# -----------------------------------------------------------------------------
def read_plan(path):
    with open(path, encoding="utf-8") as plan:
        lines = plan.read().split("\n")
    start = None
    for i in range(len(lines) - 1):
        if lines[i].strip() == "Cover points" and re.fullmatch(r"[=\-~^]{5,}", lines[i + 1]):
            start = i + 2
            break
    if start is None:
        fail(f"{path} has no Cover points section")
    names = []
    rules = 0
    for text in lines[start:]:
        if re.fullmatch(r"[=\-~^]{5,}", text) and names:
            break
        if re.fullmatch(r"=+( +=+)+", text):
            rules += 1
            if rules == 3:
                break
            continue
        match = re.match(r"``(c_[a-z0-9_]+)``", text)
        if rules == 2 and match:
            names.append(match.group(1))
    if not names:
        fail(f"{path} lists no cover point")
    return names


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--misses", required=True)
    args = parser.parse_args()

    units = args.units.split()
    points = read_points(args.data)
    rules = read_exclusions(args.exclusions)
    names = read_plan(args.plan)

    lines = {unit: [0, 0] for unit in units}
    branches = {unit: [0, 0] for unit in units}
    excluded = defaultdict(int)
    covers = defaultdict(lambda: [0, 0])
    misses = []

    for (path, line, column, kind, arm), count in sorted(points.items()):
        unit, file = unit_of(path)
        if unit == "dv":
            continue
        if unit is None:
            fail(f"point in {path} outside rtl/ and dv/")
        if unit == "checkers":
            if kind == "user":
                covers[arm][0] += 1
                covers[arm][1] += count
            elif kind not in {"line", "branch"}:
                fail(f"{path}:{line} point of type {kind} not counted")
            continue
        if unit not in lines:
            fail(f"{file}:{line} is in unit {unit}, which is not reported")

        if kind == "line" and arm in LINE_KINDS:
            in_line, in_branch = True, arm in ARMS
        elif kind == "branch" and arm in BRANCH_ARMS:
            in_line, in_branch = False, True
        else:
            fail(f"{file}:{line} point {kind}/{arm} not parsed")

        text = source_line(args.root, file, line)
        rule = next((r for r in rules if r["file"] == file and r["arm"] in ("*", arm)
                     and r["regex"].search(text)), None)
        if rule:
            rule["used"] += 1
            excluded[unit] += 1
            continue

        hit = 1 if count > 0 else 0
        if in_line:
            lines[unit][0] += hit
            lines[unit][1] += 1
        if in_branch:
            branches[unit][0] += hit
            branches[unit][1] += 1
        if not hit:
            misses.append(f"{file}:{line}  {kind}/{arm}  {text.strip()}")

    with open(args.misses, "w", encoding="utf-8") as out:
        out.write("\n".join(misses) + ("\n" if misses else ""))

    # Figures per unit
    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 0.0

    def row(name, line_pair, branch_pair, skipped):
        print(f"{name:<10} {line_pair[0]:>7} {line_pair[1]:>7} {percent(line_pair):6.1f}% "
              f"{branch_pair[0]:>7} {branch_pair[1]:>7} {percent(branch_pair):6.1f}% {skipped:>9}")

    errors = []
    print(f"{'unit':<10} {'line':>7} {'of':>7} {'%':>7} {'branch':>7} {'of':>7} {'%':>7} {'excluded':>9}")
    total_line, total_branch = [0, 0], [0, 0]
    for unit in units:
        line_pair, branch_pair = lines[unit], branches[unit]
        for total, pair in ((total_line, line_pair), (total_branch, branch_pair)):
            total[0] += pair[0]
            total[1] += pair[1]
        row(unit, line_pair, branch_pair, excluded[unit])
        if line_pair[1] == 0:
            errors.append(f"no line points in unit {unit}")
        elif percent(line_pair) < LIMIT:
            errors.append(f"line coverage of {unit} below {LIMIT:.0f}%")
        if branch_pair[1] and percent(branch_pair) < LIMIT:
            errors.append(f"branch coverage of {unit} below {LIMIT:.0f}%")
    row("total", total_line, total_branch, sum(excluded.values()))
    for name, pair in (("line", total_line), ("branch", total_branch)):
        if percent(pair) < LIMIT:
            errors.append(f"total {name} coverage below {LIMIT:.0f}%")

    for rule in rules:
        if not rule["used"]:
            errors.append(f"exclusion {rule['at']} matches no point")

    # Cover points
    print()
    print(f"{'cover point':<28} {'hits':>10}")
    for name in names:
        instances, hits = covers.get(name, (0, 0))
        print(f"{name:<28} {hits:>10}")
        if not instances:
            errors.append(f"cover point {name} is not in the build")
        elif not hits:
            errors.append(f"cover point {name} not hit")
    others = sorted(set(covers) - set(names))
    if others:
        print(f"not in the plan: {', '.join(others)}")

    if errors:
        for error in errors:
            print(f"coverage: {error}")
        fail(f"{len(errors)} problems")
    print("coverage: every unit, total and cover point met")


if __name__ == "__main__":
    main()
