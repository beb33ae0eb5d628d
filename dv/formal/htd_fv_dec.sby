# -----------------------------------------------------------------------------
# htd_fv_dec.sby : decode progress, hand-over and drain records, unbounded
# -----------------------------------------------------------------------------

[tasks]
p2
p4

[options]
mode prove

[engines]
abc pdr

[script]
p2: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=2 -D HTD_L_MAX=64 -f files.f --top htd_fv_dec
p4: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=4 -D HTD_L_MAX=64 -f files.f --top htd_fv_dec
prep -top htd_fv_dec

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
htd_fv_dec_chk.sv
htd_fv_dec.sv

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
htd_fv_dec_chk.sv
htd_fv_dec.sv
htd_fv_check.svh
