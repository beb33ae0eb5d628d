# -----------------------------------------------------------------------------
# htd_fv_flow_out.sby : drain record to its status word, k-induction
# -----------------------------------------------------------------------------

[tasks]
p2     prove size2
p4     prove size4
cover2 cover size2

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 28

[engines]
smtbmc yices

[script]
size2: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=2 -D HTD_L_MAX=64 -f files.f --top htd_fv_flow_out
size4: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=4 -D HTD_L_MAX=64 -f files.f --top htd_fv_flow_out
prep -top htd_fv_flow_out

[file files.f]
htd_pkg.sv
htd_regfile.sv
htd_fifo.sv
htd_out_crc.sv
htd_out_pack.sv
htd_fv_rules.sv
htd_fv_flow_out.sv

[files]
../../rtl/htd_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
../../rtl/htd_out_crc.sv
../../rtl/htd_out_pack.sv
htd_fv_rules.sv
htd_fv_flow_out.sv
htd_fv_check.svh
