# -----------------------------------------------------------------------------
# htd_fv_net.sby : exclusive sub-bank ownership for any schedule
# -----------------------------------------------------------------------------

[tasks]
p4     prove size4
p8     prove size8
p16    prove size16
cover4 cover size4

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
size4: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=4 -D HTD_L_MAX=64 -f files.f --top htd_fv_net
size8: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=8 -D HTD_L_MAX=64 -f files.f --top htd_fv_net
size16: read_slang -D FORMAL -D SYNTHESIS -D HTD_P_MAX=16 -D HTD_L_MAX=64 -f files.f --top htd_fv_net
prep -top htd_fv_net

[file files.f]
htd_pkg.sv
htd_qpp_agu.sv
htd_bank_net.sv
htd_fv_rules.sv
htd_fv_net_chk.sv
htd_fv_net.sv

[files]
../../rtl/htd_pkg.sv
../../rtl/htd_qpp_agu.sv
../../rtl/htd_bank_net.sv
htd_fv_rules.sv
htd_fv_net_chk.sv
htd_fv_net.sv
htd_fv_check.svh
