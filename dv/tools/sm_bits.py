#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# sm_bits.py : state-metric memory bits of the elaborated builds
# -----------------------------------------------------------------------------
"""Sum depth x width over every window and boundary memory of every SISO,
as Yosys elaborates them, for the compressed and the uncompressed build."""

import json
import os
import re
import subprocess
import sys
from pathlib import Path

LIMIT = 0.78
STATE_METRIC = re.compile(r"^g_siso\[\d+\]\.u_siso\.(u_win_mem\.u_beta_store|u_bnd_mem\.u_store)\.mem_r$")


def memory_bits(compress_en, out_dir):
    json_path = out_dir / f"mem_cmp{compress_en}.json"
    script = (
        f"read_slang -f rtl/htd_top.f --top htd_top -D SYNTHESIS -G COMPRESS_EN={compress_en}; "
        "hierarchy -top htd_top; memory_collect; select t:$mem_v2; "
        f"write_json -selected {json_path}"
    )
    env = dict(os.environ, TMPDIR="/tmp")
    subprocess.run(["yosys", "-q", "-p", script], check=True, env=env)
    cells = json.loads(json_path.read_text())["modules"]["htd_top"]["cells"]

    total = 0
    count = 0
    for name, cell in cells.items():
        if STATE_METRIC.match(name):
            width = int(cell["parameters"]["WIDTH"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            print(f"  cmp{compress_en} {name}: {size} x {width}")
            total += width * size
            count += 1
    if count == 0:
        sys.exit(f"sm_bits: no state-metric memory found in build cmp{compress_en}")
    return total, count


def main():
    out_dir = Path(sys.argv[1] if len(sys.argv) > 1 else "build/sm_bits")
    out_dir.mkdir(parents=True, exist_ok=True)
    compressed, count_c = memory_bits(1, out_dir)
    raw, count_r = memory_bits(0, out_dir)
    if count_c != count_r:
        sys.exit("sm_bits: the builds have different memory counts")
    ratio = compressed / raw
    print(f"state-metric memory bits: compressed {compressed}, uncompressed {raw}, "
          f"ratio {100 * ratio:.1f} % (target <= {100 * LIMIT:.0f} %)")
    passed = ratio <= LIMIT
    print(f"{int(passed)} passed, {int(not passed)} failed")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
