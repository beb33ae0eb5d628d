#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# coverage_report.py : line, branch and cover-point report of rtl/
# -----------------------------------------------------------------------------
"""Line, branch and cover-point report of rtl/ from merged Verilator data."""

import argparse
import os
import re
import sys
from collections import defaultdict

TARGET_PERCENT = 90.0
ARM_COMMENTS = {"if", "elsif", "else", "case"}
KINDS = {"unreachable", "simulation-only"}
SUMMARY_LINE = re.compile(r"^[0-9]+ passed, 0 failed$", re.MULTILINE)


class InputError(Exception):
    pass


# =============================================================================
# Inputs
# =============================================================================

def read_points(path):
    """Points of a Verilator coverage file as (keys, count)."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            keys = {}
            for field in body[3:].split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    keys[name] = value
            points.append((keys, int(count)))
    if not points:
        raise InputError(f"{path}: no coverage points")
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 3)
            if len(fields) < 4 or len(fields[3].split()) < 3:
                raise InputError(f"{path}:{number}: needs file, lines, kind and a reason")
            name, span, kind, reason = fields
            if kind not in KINDS:
                raise InputError(f"{path}:{number}: kind '{kind}' is not one of {sorted(KINDS)}")
            match = re.fullmatch(r"([0-9]+)(?:-([0-9]+))?", span)
            if not match:
                raise InputError(f"{path}:{number}: bad line range '{span}'")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if last < first:
                raise InputError(f"{path}:{number}: empty line range '{span}'")
            exclusions.append({"where": f"{path}:{number}", "file": name, "first": first,
                               "last": last, "kind": kind, "reason": reason, "points": 0,
                               "hits": 0})
    return exclusions


def check_runs(runs_dir, runs):
    errors = []
    for run in runs:
        stem = os.path.join(runs_dir, run)
        try:
            with open(stem + ".rc", encoding="utf-8") as handle:
                code = handle.read().strip()
        except OSError:
            errors.append(f"run {run}: no exit code, the run did not happen")
            continue
        if code != "0":
            errors.append(f"run {run}: exit code {code}")
        try:
            with open(stem + ".log", encoding="utf-8", errors="replace") as handle:
                log = handle.read()
        except OSError:
            log = ""
        if not SUMMARY_LINE.search(log):
            errors.append(f"run {run}: no '<n> passed, 0 failed' line in {stem}.log")
        if not os.path.isfile(stem + ".dat"):
            errors.append(f"run {run}: no coverage data {stem}.dat")
    return errors


def plan_cover_points(path):
    with open(path, encoding="utf-8") as handle:
        names = re.findall(r"^``(c_[a-z0-9_]+)``", handle.read(), re.MULTILINE)
    if not names:
        raise InputError(f"{path}: no table row that starts with a cover point ``c_name``")
    return list(dict.fromkeys(names))


def bind_cover_points(path):
    with open(path, encoding="utf-8") as handle:
        names = re.findall(r"^\s*(c_[a-z0-9_]+)\s*:\s*$", handle.read(), re.MULTILINE)
    if not names:
        raise InputError(f"{path}: no labelled cover statements")
    return set(names)


# =============================================================================
# Coverage
# =============================================================================

def merge_rtl_points(points):
    merged = defaultdict(int)
    lines_of = {}
    for keys, count in points:
        name = keys.get("f", "")
        kind = keys.get("t")
        if not (name.startswith("rtl/") and name.endswith(".sv")) or kind not in ("line", "branch"):
            continue
        key = (name, int(keys["l"]), int(keys.get("n", 0)), kind, keys.get("o", ""))
        merged[key] += count
        lines_of.setdefault(key, set()).update(line_set(keys.get("S", "")))
    return merged, lines_of


def apply_exclusions(merged, lines_of, exclusions):
    def excluding(name, line):
        for item in exclusions:
            if item["file"] == name and item["first"] <= line <= item["last"]:
                return item
        return None

    kept = {}
    kept_lines = {}
    for key, count in merged.items():
        name, line = key[0], key[1]
        item = excluding(name, line)
        if item:
            item["points"] += 1
            item["hits"] += count
            continue
        kept[key] = count
        kept_lines[key] = {n for n in lines_of[key] if not excluding(name, n)}
    errors = []
    for item in exclusions:
        if item["points"] == 0:
            errors.append(f"{item['where']}: exclusion {item['file']} "
                          f"{item['first']}-{item['last']} matches no coverage point")
        elif item["kind"] == "unreachable" and item["hits"] > 0:
            errors.append(f"{item['where']}: {item['file']} {item['first']}-{item['last']} "
                          f"is excluded as unreachable but was hit {item['hits']} times")
    return kept, kept_lines, errors


def file_figures(kept, kept_lines):
    figures = defaultdict(lambda: {"lines": {}, "arms": []})
    for key, count in kept.items():
        name = key[0]
        entry = figures[name]
        for line in kept_lines[key]:
            entry["lines"][line] = entry["lines"].get(line, False) or count > 0
        if key[3] == "branch" or key[4] in ARM_COMMENTS:
            entry["arms"].append((key[1], key[4], count))
    return figures


def ranges(numbers):
    text = []
    numbers = sorted(numbers)
    start = previous = None
    for number in numbers + [None]:
        if start is None:
            start = previous = number
        elif number is not None and number == previous + 1:
            previous = number
        else:
            text.append(str(start) if start == previous else f"{start}-{previous}")
            start = previous = number
    return ", ".join(text)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# =============================================================================
# Report
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--merged", required=True)
    parser.add_argument("--runs-dir", required=True)
    parser.add_argument("--runs", required=True, help="space-separated run names")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--bind", required=True)
    parser.add_argument("--target", type=float, default=TARGET_PERCENT)
    args = parser.parse_args()

    try:
        for path in (args.merged, args.exclusions, args.plan, args.bind):
            if not os.path.isfile(path):
                raise InputError(f"{path}: missing")
        runs = args.runs.split()
        if not runs:
            raise InputError("no runs named")
        errors = check_runs(args.runs_dir, runs)
        points = read_points(args.merged)
        exclusions = read_exclusions(args.exclusions)
        planned = plan_cover_points(args.plan)
        bound = bind_cover_points(args.bind)
        for name in sorted(bound - set(planned)):
            errors.append(f"{args.bind}: cover point {name} is missing from {args.plan}")
        merged, lines_of = merge_rtl_points(points)
        if not merged:
            raise InputError(f"{args.merged}: no line or branch points of rtl/")
        kept, kept_lines, exclusion_errors = apply_exclusions(merged, lines_of, exclusions)
        errors += exclusion_errors
        if errors:
            raise InputError("\n".join(errors))
    except (InputError, OSError, ValueError) as problem:
        print(f"coverage_report: error: {problem}".replace("\n", "\ncoverage_report: error: "))
        print("coverage_report: no figures, an input is missing or broken")
        return 2

    print(f"Runs: {len(runs)}, every one passed")
    print(f"Exclusions: {len(exclusions)} ranges, {sum(e['points'] for e in exclusions)} points")
    print()

    # -------------------------------------------------------------------------
    # Line and branch figures
    # -------------------------------------------------------------------------

    figures = file_figures(kept, kept_lines)
    header = f"{'File':30s} {'Lines':<19s}   {'Branches':<19s}"
    print(header.rstrip())
    print("-" * len(header))
    line_hit = line_total = arm_hit = arm_total = 0
    for name in sorted(figures):
        entry = figures[name]
        lines_here = len(entry["lines"])
        lines_hit = sum(entry["lines"].values())
        arms_here = len(entry["arms"])
        arms_hit = sum(1 for arm in entry["arms"] if arm[2] > 0)
        line_hit += lines_hit
        line_total += lines_here
        arm_hit += arms_hit
        arm_total += arms_here
        print(f"{name:30s} {lines_hit:5d}/{lines_here:<5d} {percent(lines_hit, lines_here):5.1f} %"
              f"   {arms_hit:5d}/{arms_here:<5d} {percent(arms_hit, arms_here):5.1f} %")
    print("-" * len(header))
    line_percent = percent(line_hit, line_total)
    arm_percent = percent(arm_hit, arm_total)
    print(f"{'Total':30s} {line_hit:5d}/{line_total:<5d} {line_percent:5.1f} %"
          f"   {arm_hit:5d}/{arm_total:<5d} {arm_percent:5.1f} %")
    print()

    print("Uncovered after exclusions")
    uncovered = False
    for name in sorted(figures):
        entry = figures[name]
        missed_lines = [line for line, hit in entry["lines"].items() if not hit]
        missed_arms = sorted({f"{arm[0]} {arm[1]}" for arm in entry["arms"] if arm[2] == 0},
                             key=lambda text: int(text.split()[0]))
        if missed_lines:
            print(f"  {name}: lines {ranges(missed_lines)}")
            uncovered = True
        if missed_arms:
            print(f"  {name}: arms {', '.join(missed_arms)}")
            uncovered = True
    if not uncovered:
        print("  none")
    print()

    # -------------------------------------------------------------------------
    # Cover points
    # -------------------------------------------------------------------------

    counts = defaultdict(int)
    for keys, count in points:
        if keys.get("t") == "user":
            counts[keys.get("o", "")] += count

    checks = []
    checks.append((f"line coverage {line_percent:.1f} % >= {args.target:.0f} %",
                   line_percent >= args.target))
    checks.append((f"branch coverage {arm_percent:.1f} % >= {args.target:.0f} %",
                   arm_percent >= args.target))

    print(f"{'Cover point':34s} {'Hits':>10s}")
    print("-" * 45)
    for name in planned:
        found = name in counts
        hits = counts.get(name, 0)
        shown = f"{hits:10d}" if found else f"{'absent':>10s}"
        print(f"{name:34s} {shown}")
        checks.append((f"cover point {name} hit", found and hits > 0))
    print()

    passed = sum(1 for _, ok in checks if ok)
    failed = len(checks) - passed
    for what, ok in checks:
        if not ok:
            print(f"FAIL {what}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
