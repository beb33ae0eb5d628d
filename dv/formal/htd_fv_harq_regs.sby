# -----------------------------------------------------------------------------
# htd_fv_harq_regs.sby : HARQ shadow descriptor and posted descriptors
# -----------------------------------------------------------------------------

# The shadow task proves the register file side by k-induction, because the
# post verdict looks one cycle back. The whole task carries a followed post
# through the descriptor queue. The bmc task checks the latter from reset to
# a depth of 26 cycles.
#
# The whole task carries the a_inv_* invariants, which place the followed
# job and the tags around it in the job controller. They are 3-inductive, so
# the task runs k-induction, which closes in under a minute.

[tasks]
shadow     prove shadow_group
whole      prove whole_group
whole_bmc  bmc whole_group
cover

[options]
prove: mode prove
shadow: depth 4
whole: depth 3
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 40

[engines]
shadow: smtbmc yices
whole: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D HTD_HARQ_K_MAX=64 -D HTD_HARQ_STORE_CAP=1024 -f files.f --top htd_fv_harq_regs
prep -top htd_fv_harq_regs
shadow_group: chformal -assert -remove c:a_post_whole c:a_inv_*
whole_group: chformal -assert -remove c:a_* c:a_post_whole %d c:a_inv_* %d
whole_bmc: chformal -assert -remove c:a_inv_*
cover: chformal -assert -remove c:a_inv_*

[file files.f]
htd_harq_pkg.sv
htd_regfile.sv
htd_fifo.sv
htd_harq_regs.sv
htd_harq_desc_check.sv
htd_harq_job.sv
htd_fv_harq_rules.sv
htd_fv_harq_regs.sv

[files]
../../rtl/htd_harq_pkg.sv
../../rtl/htd_regfile.sv
../../rtl/htd_fifo.sv
../../rtl/htd_harq_regs.sv
../../rtl/htd_harq_desc_check.sv
../../rtl/htd_harq_job.sv
htd_fv_harq_rules.sv
htd_fv_harq_regs.sv
htd_fv_check.svh
