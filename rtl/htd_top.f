rtl/htd_pkg.sv
rtl/htd_ram_1p.sv
rtl/htd_ram_2p.sv
rtl/htd_regfile.sv
rtl/htd_fifo.sv
rtl/htd_sm_compress.sv
rtl/htd_sm_restore.sv
rtl/htd_job_ctrl.sv
rtl/htd_apb_regs.sv
rtl/htd_ingest.sv
rtl/htd_ingest_rows.sv
rtl/htd_tail_metric.sv
rtl/htd_crc_seed.sv
rtl/htd_llr_buf.sv
rtl/htd_llr_feed.sv
rtl/htd_qpp_agu.sv
rtl/htd_bank_net.sv
rtl/htd_apriori_mem.sv
rtl/htd_hd_buf.sv
rtl/htd_crc_acc.sv
rtl/htd_iter_ctrl.sv
rtl/htd_dec_core.sv
rtl/htd_bmu.sv
rtl/htd_acs_r4.sv
rtl/htd_llr_r4.sv
rtl/htd_win_mem.sv
rtl/htd_bnd_mem.sv
rtl/htd_siso.sv
rtl/htd_out_crc.sv
rtl/htd_out_pack.sv
rtl/htd_top.sv
