# -----------------------------------------------------------------------------
# htd_fv_flow_load.sby : taken job loaded in a bound, k-induction
# -----------------------------------------------------------------------------

[tasks]
p2     prove size2
p4     prove size4
cover2 cover size2

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 28

[engines]
smtbmc yices

[script]
size2: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=2 -D HTD_L_MAX=64 -f files.f --top htd_fv_flow_load
size4: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=4 -D HTD_L_MAX=64 -f files.f --top htd_fv_flow_load
prep -top htd_fv_flow_load

[file files.f]
htd_pkg.sv
htd_regfile.sv
htd_fifo.sv
htd_crc_seed.sv
htd_tail_metric.sv
htd_ingest_rows.sv
htd_ingest.sv
htd_fv_rules.sv
htd_fv_flow_bounds.sv
htd_fv_flow_load.sv

[files]
../../rtl/htd_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
../../rtl/htd_crc_seed.sv
../../rtl/htd_tail_metric.sv
../../rtl/htd_ingest_rows.sv
../../rtl/htd_ingest.sv
htd_fv_rules.sv
htd_fv_flow_bounds.sv
htd_fv_flow_load.sv
htd_fv_check.svh
