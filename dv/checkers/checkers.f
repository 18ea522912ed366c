dv/checkers/ids_rd_if_chk.sv
dv/checkers/ids_wr_if_chk.sv
dv/checkers/ids_fifo_chk.sv
dv/checkers/ids_fifo_bind.sv
dv/checkers/ids_cmd_chk.sv
dv/checkers/ids_cmd_bind.sv
dv/checkers/ids_axi_chk.sv
dv/checkers/ids_axi_rd_chk.sv
dv/checkers/ids_axi_bind.sv
dv/checkers/ids_bsr_chk.sv
dv/checkers/ids_bsr_bind.sv
dv/checkers/ids_cabac_engine_chk.sv
dv/checkers/ids_ref_chk.sv
dv/checkers/ids_ref_lock_chk.sv
dv/checkers/ids_ref_miss_chk.sv
dv/checkers/ids_mci_chk.sv
dv/checkers/ids_mci_filt_chk.sv
dv/checkers/ids_mci_bank_chk.sv
dv/checkers/ids_mci_wp_chk.sv
dv/checkers/ids_mci_wp_lane_chk.sv
dv/checkers/ids_mci_buf_chk.sv
dv/checkers/ids_ipr_chk.sv
dv/checkers/ids_dbf_chk.sv
dv/checkers/ids_cabac_chk.sv
dv/checkers/ids_cabac_bind.sv
dv/checkers/ids_cavlc_chk.sv
dv/checkers/ids_cavlc_resid_chk.sv
dv/checkers/ids_itq_chk.sv
dv/checkers/ids_itq_scale_chk.sv
dv/checkers/ids_itq_scale_lane_chk.sv
dv/checkers/ids_itq_idct4_chk.sv
dv/checkers/ids_itq_idct8_chk.sv
dv/checkers/ids_itq_idct8_1d_chk.sv
dv/checkers/ids_mbp_chk.sv
dv/checkers/ids_mbp_ctl_chk.sv
dv/checkers/ids_mbp_bind.sv
dv/checkers/ids_mbp_out_chk.sv
dv/checkers/ids_line_store_chk.sv
dv/checkers/ids_axi_spill_chk.sv
dv/checkers/ids_spill_bind.sv
