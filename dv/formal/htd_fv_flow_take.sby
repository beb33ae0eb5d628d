# -----------------------------------------------------------------------------
# htd_fv_flow_take.sby : queue head taken by ingest in a bound, k-induction
# -----------------------------------------------------------------------------

[tasks]
p2     prove size2
p4     prove size4
cover4 cover size4

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

# HOLD_MAX defaults to the bound of the load proof at the same size, so the
# two proofs chain.
[script]
size2: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=2 -D HTD_L_MAX=64 -f files.f --top htd_fv_flow_take
size4: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=4 -D HTD_L_MAX=64 -f files.f --top htd_fv_flow_take
prep -top htd_fv_flow_take

# The open of the held job is cut to a free signal, which u_hold_fair
# bounds. The load proof bounds the open itself.
cutpoint w:u_ingest.open_now

[file files.f]
htd_pkg.sv
htd_regfile.sv
htd_fifo.sv
htd_job_ctrl.sv
htd_crc_seed.sv
htd_tail_metric.sv
htd_ingest_rows.sv
htd_ingest.sv
htd_fv_flow_bounds.sv
htd_fv_flow_take.sv

[files]
../../rtl/htd_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
../../rtl/htd_job_ctrl.sv
../../rtl/htd_crc_seed.sv
../../rtl/htd_tail_metric.sv
../../rtl/htd_ingest_rows.sv
../../rtl/htd_ingest.sv
htd_fv_flow_bounds.sv
htd_fv_flow_take.sv
htd_fv_check.svh
