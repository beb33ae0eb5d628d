# -----------------------------------------------------------------------------
# htd_fv_flow_start.sby : loaded job starts once it has room, k-induction
# -----------------------------------------------------------------------------

[tasks]
p2     prove size2
p4     prove size4
cover2 cover size2

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 64

[engines]
smtbmc yices

[script]
size2: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=2 -D HTD_L_MAX=64 -f files.f --top htd_fv_flow_start
size4: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=4 -D HTD_L_MAX=64 -f files.f --top htd_fv_flow_start
prep -top htd_fv_flow_start

# The CRC result of the decode core is cut to a free signal, so an early
# stop may come after any natural half-iteration.
cutpoint w:u_dec.crc_ok

[file files.f]
htd_pkg.sv
htd_regfile.sv
htd_fifo.sv
htd_ram_2p.sv
htd_qpp_agu.sv
htd_bank_net.sv
htd_apriori_mem.sv
htd_hd_buf.sv
htd_crc_acc.sv
htd_llr_feed.sv
htd_iter_ctrl.sv
htd_dec_core.sv
htd_fv_rules.sv
htd_fv_flow_start.sv

[files]
../../rtl/htd_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
../../rtl/htd_ram_2p.sv
../../rtl/htd_qpp_agu.sv
../../rtl/htd_bank_net.sv
../../rtl/htd_apriori_mem.sv
../../rtl/htd_hd_buf.sv
../../rtl/htd_crc_acc.sv
../../rtl/htd_llr_feed.sv
../../rtl/htd_iter_ctrl.sv
../../rtl/htd_dec_core.sv
htd_fv_rules.sv
htd_fv_flow_start.sv
htd_fv_check.svh
