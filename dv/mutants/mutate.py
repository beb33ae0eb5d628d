#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# mutate.py : candidate lines, fault choice and application
# -----------------------------------------------------------------------------
"""Helper of draw.sh and run.sh for one-line RTL faults."""

import random
import re
import sys
from pathlib import Path

# Fixed operator list, tried in a random order per line; the first that
# applies to the line gives the fault.
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("add-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-add", r"(?<=\s)-(?=\s)", "+"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-inv", r"~(?=[A-Za-z_(])", ""),
    ("bitand-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("xor-or", r"(?<=\s)\^(?=\s)", "|"),
    ("lt-ge", r"(?<=\s)<(?=\s)", ">="),
    ("gt-le", r"(?<=\s)>(?=\s)", "<="),
]

# the unit test that runs first against a mutant of each file
UNIT_TESTS = {
    "test-siso": "htd_siso htd_bmu htd_acs_r4 htd_llr_r4 htd_win_mem htd_bnd_mem",
    "test-sm-comp": "htd_sm_compress htd_sm_restore",
    "test-dec": "htd_dec_core htd_iter_ctrl htd_llr_feed htd_qpp_agu htd_bank_net htd_apriori_mem htd_hd_buf htd_crc_acc",
    "test-ingest": "htd_ingest htd_ingest_rows htd_tail_metric htd_crc_seed htd_llr_buf",
    "test-regs": "htd_job_ctrl htd_apb_regs htd_fifo",
    "test-pack": "htd_out_pack htd_out_crc",
}

SKIP = re.compile(r"^\s*(//|assert|assume|cover|a_|c_|\$|`|else \$|localparam|parameter|import|typedef|module|input|output)")


def logic_lines(path):
    """Yield (number, text) of lines outside assertion blocks and comments."""
    in_checks = False
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code):
            continue
        yield number, code


def faults(code):
    return [(name, pattern, new) for name, pattern, new in OPERATORS if re.search(pattern, code)]


def candidates(path):
    """Print lines with at least one fault whose code is unique in the file."""
    counts = {}
    for text in Path(path).read_text().splitlines():
        key = text.split("//")[0].strip()
        counts[key] = counts.get(key, 0) + 1
    for number, code in logic_lines(path):
        if faults(code) and counts[code.strip()] == 1:
            print(f"{path}:{number}:")


def row(entry, klass, ident):
    path, number, _ = entry.split(":", 2)
    text = Path(path).read_text().splitlines()[int(number) - 1]
    code = text.split("//")[0]
    choices = faults(code)
    random.Random(f"{path}:{number}").shuffle(choices)
    name, pattern, new = choices[0]
    match = re.search(pattern, code)
    mutated = code[: match.start()] + new + code[match.end():]
    module = Path(path).stem
    test = next(name for name, modules in UNIT_TESTS.items() if module in modules.split())
    print(f"M{int(ident):02d}\t{klass}\t{path}\t{number}\t{code.strip()}\t{mutated.strip()}\t{test}")


def apply(root, path, old, new):
    """Replace the one line whose code reads old; fail if it is gone or not unique."""
    target = Path(root) / path
    lines = target.read_text().splitlines(keepends=True)
    hits = [index for index, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if len(hits) != 1:
        sys.exit(f"mutate: line {'gone' if not hits else 'not unique'} in {path}: {old}")
    index = hits[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))


def main():
    command = sys.argv[1]
    if command == "candidates":
        candidates(sys.argv[2])
    elif command == "row":
        row(sys.argv[2], sys.argv[3], sys.argv[4])
    elif command == "apply":
        apply(*sys.argv[2:6])
    else:
        sys.exit(f"mutate: unknown command {command}")


if __name__ == "__main__":
    main()
