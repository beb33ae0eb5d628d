# -----------------------------------------------------------------------------
# htd_fv_harq_out.sby : HARQ output block length, flags and done bound
# -----------------------------------------------------------------------------

# The stream task proves the stream rules, the flags task the block length
# and lane contents. The bmc task checks the latter from reset to a depth of
# 32 cycles.
#
# The flags and bound tasks carry the a_inv_* invariants, which place every
# issued beat between the sequencer and the port. With them the flags are
# 3-inductive, so k-induction closes in seconds, while abc pdr did not
# converge within ten minutes. The bound task adds the pace of the beats
# against the wait counter, which k-induction closes at a depth of 12.
# Without it the depth had to pass the length of the slowest block (38).

[tasks]
stream     prove free stream_group
flags      prove free flags_group
flags_bmc  bmc free flags_group
bound      prove fair
cover      cover fair

[options]
prove: mode prove
flags: depth 3
bound: depth 12
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 40

[engines]
stream: abc pdr
flags: smtbmc yices
bound: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
free: read_slang -D FORMAL -D SYNTHESIS -D HTD_HARQ_K_MAX=64 -D HTD_HARQ_STORE_CAP=1024 -G FAIR=0 -f files.f --top htd_fv_harq_out
fair: read_slang -D FORMAL -D SYNTHESIS -D HTD_HARQ_K_MAX=64 -D HTD_HARQ_STORE_CAP=1024 -G FAIR=1 -f files.f --top htd_fv_harq_out
prep -top htd_fv_harq_out

# The beat queue is small, and as flip-flops it keeps the cover search fast.
memory_map
stream_group: chformal -assert -remove c:a_block_flags c:a_first_mark c:a_padding c:a_done_bound c:a_inv_*
flags_group: chformal -assert -remove c:a_* c:a_block_flags %d c:a_first_mark %d c:a_padding %d c:a_inv_* %d
flags_bmc: chformal -assert -remove c:a_inv_*
cover: chformal -assert -remove c:a_inv_* c:g_bound.a_inv_*
bound: chformal -assert -remove c:a_* c:a_done_bound %d c:a_inv_* %d

[file files.f]
htd_harq_pkg.sv
htd_regfile.sv
htd_fifo.sv
htd_harq_out.sv
htd_fv_harq_rules.sv
htd_fv_harq_out.sv

[files]
../../rtl/htd_harq_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
../../rtl/htd_harq_out.sv
htd_fv_harq_rules.sv
htd_fv_harq_out.sv
htd_fv_check.svh
