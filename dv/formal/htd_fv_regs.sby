# -----------------------------------------------------------------------------
# htd_fv_regs.sby : shadow descriptor, posts and aborts, unbounded
# -----------------------------------------------------------------------------

[tasks]
es1
es0

[options]
mode prove

[engines]
abc pdr

[script]
es1: read_slang -D FORMAL -D SYNTHESIS -G EARLY_STOP_EN=1 htd_pkg.sv htd_regfile.sv htd_fifo.sv htd_job_ctrl.sv htd_apb_regs.sv htd_fv_regs.sv --top htd_fv_regs
es0: read_slang -D FORMAL -D SYNTHESIS -G EARLY_STOP_EN=0 htd_pkg.sv htd_regfile.sv htd_fifo.sv htd_job_ctrl.sv htd_apb_regs.sv htd_fv_regs.sv --top htd_fv_regs
prep -top htd_fv_regs

[files]
../../rtl/htd_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
../../rtl/htd_job_ctrl.sv
../../rtl/htd_apb_regs.sv
htd_fv_regs.sv
htd_fv_check.svh
