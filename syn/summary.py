#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# summary.py : cell count, macros and slack from a synthesis run
# -----------------------------------------------------------------------------
"""Print the synthesis figures and fail when a report section is missing."""

import re
import sys
from pathlib import Path


def need(pattern, text, what):
    match = re.search(pattern, text, re.MULTILINE)
    if match is None:
        sys.exit(f"summary: {what} not found")
    return match


def main():
    out_dir = Path(sys.argv[1])
    stat = (out_dir / "stat.txt").read_text()

    cells = need(r"^\s*(\d+)\s+\S+\s+cells$|Number of cells:\s+(\d+)", stat, "cell count")
    cell_count = next(group for group in cells.groups() if group)
    area = need(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", stat, "chip area").group(1)
    macros = {}
    for name in re.findall(r"(RM_IHPSG13_\w+)", stat):
        macros.setdefault(name, 0)
    for match in re.finditer(r"^\s*(\d+)\s+(?:\S+\s+)?(RM_IHPSG13_\w+)$|^\s*(RM_IHPSG13_\w+)\s+(\d+)$", stat, re.MULTILINE):
        count = match.group(1) or match.group(4)
        name = match.group(2) or match.group(3)
        macros[name] = int(count)

    print(f"cells       {cell_count}")
    print(f"area_um2    {area}")
    for name, count in sorted(macros.items()):
        print(f"macro       {name} x {count}")

    for corner in ("slow", "fast"):
        log = (out_dir / f"sta_{corner}.log").read_text()
        setup = need(r"^worst slack max\s+(-?[\d.]+)", log, f"{corner} setup slack").group(1)
        hold = need(r"^worst slack min\s+(-?[\d.]+)", log, f"{corner} hold slack").group(1)
        print(f"{corner:<5} setup {setup} ns, hold {hold} ns")


if __name__ == "__main__":
    main()
