#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# draw.sh : draw mutant lines and faults into mutants.tsv
# -----------------------------------------------------------------------------
# Usage: dv/mutants/draw.sh COUNT [TABLE]
# Appends COUNT new rows, half in control files and half in datapath files.
# Earlier rows are never redrawn or removed.
set -euo pipefail

count=${1:?count}
table=${2:-dv/mutants/mutants.tsv}
here=$(dirname "$0")

control_files="htd_job_ctrl htd_apb_regs htd_iter_ctrl htd_dec_core htd_ingest htd_out_pack htd_fifo htd_llr_feed htd_hd_buf"
datapath_files="htd_siso htd_bmu htd_acs_r4 htd_llr_r4 htd_win_mem htd_bnd_mem htd_sm_compress htd_sm_restore htd_qpp_agu htd_bank_net htd_apriori_mem htd_crc_acc htd_crc_seed htd_tail_metric htd_ingest_rows htd_out_crc htd_llr_buf"

candidates() {
  for name in $1; do
    python3 "$here/mutate.py" candidates "rtl/$name.sv"
  done
}

[ -f "$table" ] || printf 'id\tclass\tfile\tline\told\tnew\ttest\n' > "$table"
next=$(($(tail -n +2 "$table" | cut -f1 | tr -d M | sed "s/^0*//" | sort -n | tail -1) + 1))

draw() {
  local class=$1 files=$2 want=$3
  candidates "$files" | grep -v -F -f <(tail -n +2 "$table" | cut -f3,4 | tr '\t' ':' | sed 's/$/:/') \
    | shuf -n "$want" \
    | while IFS= read -r entry; do
        python3 "$here/mutate.py" row "$entry" "$class" "$next"
        next=$((next + 1))
      done
}

control=$((count / 2))
draw control "$control_files" "$control" >> "$table"
next=$(($(tail -n +2 "$table" | cut -f1 | tr -d M | sed "s/^0*//" | sort -n | tail -1) + 1))
draw datapath "$datapath_files" "$((count - control))" >> "$table"
