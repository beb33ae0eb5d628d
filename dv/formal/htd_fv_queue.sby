# -----------------------------------------------------------------------------
# htd_fv_queue.sby : job queue order, occupancy and contents, unbounded
# -----------------------------------------------------------------------------

[tasks]
p16

[options]
mode prove

[engines]
abc pdr

[script]
p16: read_slang -D FORMAL -D SYNTHESIS htd_pkg.sv htd_regfile.sv htd_fifo.sv htd_job_ctrl.sv htd_fv_rules.sv htd_fv_queue.sv --top htd_fv_queue
prep -top htd_fv_queue

[files]
../../rtl/htd_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
../../rtl/htd_job_ctrl.sv
htd_fv_rules.sv
htd_fv_queue.sv
htd_fv_check.svh
