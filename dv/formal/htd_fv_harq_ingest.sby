# -----------------------------------------------------------------------------
# htd_fv_harq_ingest.sby : HARQ accumulate runs, banks and placed values
# -----------------------------------------------------------------------------

# Each prove task keeps its own group of assertions. The k64 tasks run the
# smallest block sizes, the k128 tasks the next ones up. The bmc tasks check
# the placed positions and counts from reset to a depth of 18 cycles.
#
# The unbounded placed and values tasks carry the a_inv_* invariants and
# run k-induction. For the values task they tie the count of placed lanes to
# the received count, the beat being placed and the lanes still in the walk,
# which makes the count check 3-inductive. For the placed task they also
# hold every planned column to placed positions and the planner to its place
# in the circular buffer, which makes the position check 4-inductive. Yices
# takes about five minutes on that step and Bitwuzla half a minute.

[tasks]
runs64      prove k64 runs
runs128     prove k128 runs
placed64    prove k64 placed
values64    prove k64 values
placed_bmc  bmc k64 placed
values_bmc  bmc k64 values
cover       cover k64

[options]
prove: mode prove
placed64: depth 4
values64: depth 3
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 30

[engines]
runs: abc pdr
placed64: smtbmc bitwuzla
values64: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
k64: read_slang -D FORMAL -D SYNTHESIS -D HTD_HARQ_K_MAX=64 -D HTD_HARQ_STORE_CAP=1024 -f files.f --top htd_fv_harq_ingest
k128: read_slang -D FORMAL -D SYNTHESIS -D HTD_HARQ_K_MAX=128 -D HTD_HARQ_STORE_CAP=1024 -f files.f --top htd_fv_harq_ingest
prep -top htd_fv_harq_ingest
runs: chformal -assert -remove c:a_runs_placed c:a_values_placed c:a_inv_*
placed: chformal -assert -remove c:a_* c:a_runs_placed %d c:a_inv_* %d
values: chformal -assert -remove c:a_* c:a_values_placed %d c:a_inv_job %d c:a_inv_partial %d c:a_inv_lanes %d c:a_inv_count %d
placed_bmc: chformal -assert -remove c:a_inv_*
values_bmc: chformal -assert -remove c:a_inv_*
cover: chformal -assert -remove c:a_inv_*

[file files.f]
htd_harq_pkg.sv
htd_regfile.sv
htd_harq_walk_cols.sv
htd_harq_walk.sv
htd_harq_ingest.sv
htd_fv_harq_rules.sv
htd_fv_harq_ingest.sv

[files]
../../rtl/htd_harq_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_harq_walk_cols.sv
../../rtl/htd_harq_walk.sv
../../rtl/htd_harq_ingest.sv
htd_fv_harq_rules.sv
htd_fv_harq_ingest.sv
htd_fv_check.svh
