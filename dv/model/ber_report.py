#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# ber_report.py : 1 % FER crossings and error-rate target check
# -----------------------------------------------------------------------------
"""Reads the sweep files of htd_model_main ber and float_ref.py decode.

A crossing is placed by linear interpolation of log10(FER) in Eb/N0 between
the last point above 1 % and the first point at or below it. A point with no
frame error counts as half an error there. Each crossing carries the interval
given by the crossings of the 95 % Wilson bounds of every point.
"""

import argparse
import math
import sys

TARGET_FER = 0.01
LIMIT_UNCOMPRESSED_DB = 0.1
LIMIT_FLOAT_DB = 0.3
Z95 = 1.959964


def read_table(path):
    head, rows = [], []
    with open(path) as stream:
        for line in stream:
            if line.startswith("#"):
                head.append(line[1:].strip())
            elif line.strip():
                rows.append([float(x) for x in line.split()])
    if not rows:
        raise SystemExit(f"ber_report: no points in {path}")
    return head, rows


def wilson(errors, frames):
    p = errors / frames
    denom = 1 + Z95 * Z95 / frames
    centre = (p + Z95 * Z95 / (2 * frames)) / denom
    half = Z95 * math.sqrt(p * (1 - p) / frames + Z95 * Z95 / (4 * frames * frames)) / denom
    return max(0.0, centre - half), min(1.0, centre + half)


def crossing(ebn0, fer):
    for i in range(1, len(ebn0)):
        if fer[i - 1] > TARGET_FER >= fer[i]:
            a, b = math.log10(fer[i - 1]), math.log10(max(fer[i], 1e-9))
            return ebn0[i - 1] + (a - math.log10(TARGET_FER)) / (a - b) * (ebn0[i] - ebn0[i - 1])
    return None


def curve(ebn0, frames, errors):
    point = [max(e, 0.5) / n for e, n in zip(errors, frames)]
    bounds = [wilson(e, n) for e, n in zip(errors, frames)]
    low = crossing(ebn0, [b[0] for b in bounds])
    high = crossing(ebn0, [b[1] for b in bounds])
    return crossing(ebn0, point), low, high


def text(value):
    return "none" if value is None else f"{value:.3f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("fixed")
    parser.add_argument("float")
    args = parser.parse_args()

    fixed_head, fixed = read_table(args.fixed)
    float_head, floating = read_table(args.float)
    for line in fixed_head[:1] + float_head[:1]:
        print(line)

    ebn0 = [r[0] for r in fixed]
    frames = [int(r[1]) for r in fixed]
    if [r[0] for r in floating] != ebn0 or [int(r[1]) for r in floating] != frames:
        raise SystemExit("ber_report: fixed-point and floating-point sweeps cover different points")
    step = ebn0[1] - ebn0[0] if len(ebn0) > 1 else 0.0
    print(f"Eb/N0 {ebn0[0]:.2f} to {ebn0[-1]:.2f} dB in steps of {step:.3f} dB, {frames[0]} frames per point")
    print()
    print(f"{'Eb/N0':>6} {'frames':>6} {'FER cmp':>9} {'FER unc':>9} {'FER float':>9} {'cmp only':>8} {'unc only':>8}")
    for r, f in zip(fixed, floating):
        n = r[1]
        print(f"{r[0]:6.3f} {int(n):6d} {r[2] / n:9.5f} {r[3] / n:9.5f} {f[2] / n:9.5f} {int(r[4]):8d} {int(r[5]):8d}")
    print()

    cross = {
        "compressed": curve(ebn0, frames, [r[2] for r in fixed]),
        "uncompressed": curve(ebn0, frames, [r[3] for r in fixed]),
        "floating point": curve(ebn0, frames, [f[2] for f in floating]),
    }
    print("1 % FER crossing in dB (95 % interval from the Wilson bounds of each point)")
    for name, (point, low, high) in cross.items():
        print(f"  {name:15s} {text(point):>7}  [{text(low)}, {text(high)}]")
    print()

    split = sum(int(r[4]) + int(r[5]) for r in fixed)
    if split == 0:
        print("The compressed and uncompressed builds decoded every frame alike.")
    else:
        print(f"The compressed and uncompressed builds differ on {split} frames in all.")
    print()

    failed = 0
    cmp_point, cmp_low, cmp_high = cross["compressed"]
    for name, limit in (("uncompressed", LIMIT_UNCOMPRESSED_DB), ("floating point", LIMIT_FLOAT_DB)):
        ref_point, ref_low, ref_high = cross[name]
        if cmp_point is None or ref_point is None:
            print(f"FAIL compressed against {name}: a crossing lies outside the sweep")
            failed += 1
            continue
        gap = cmp_point - ref_point
        verdict = "pass" if gap <= limit else "FAIL"
        failed += verdict != "pass"
        sure = ""
        if None not in (cmp_high, ref_low):
            worst = cmp_high - ref_low
            sure = f", worst case within the intervals {worst:.3f} dB"
        print(f"{verdict} compressed {gap:+.3f} dB from {name} (limit {limit:.1f} dB{sure})")
    print(f"{2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
