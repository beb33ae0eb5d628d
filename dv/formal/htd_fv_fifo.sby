# -----------------------------------------------------------------------------
# htd_fv_fifo.sby : htd_fifo order and occupancy, unbounded
# -----------------------------------------------------------------------------

[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=3 htd_regfile.sv htd_fifo.sv htd_fv_fifo.sv --top htd_fv_fifo
depth4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 htd_regfile.sv htd_fifo.sv htd_fv_fifo.sv --top htd_fv_fifo
prep -top htd_fv_fifo

[files]
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
htd_fv_fifo.sv
htd_fv_check.svh
