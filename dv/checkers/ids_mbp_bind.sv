// ============================================================================
// ids_mbp_bind.sv : binds the ids_mbp checkers
// ============================================================================

bind ids_mbp ids_mbp_chk #(
    .NREC(SMALL ? 2 : 8)
) u_mbp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pic_start     (pic.start),
    .active        (pic.active),
    .width_mbs     (pic.params.width_mbs),
    .height_mbs    (pic.params.height_mbs),
    .syn_valid     (syn.valid),
    .nb_req_valid  (nb.req_valid),
    .nb_req_ready  (nb.req_ready),
    .nb_rsp_valid  (nb.rsp_valid),
    .itq_valid     (itq_info.valid),
    .itq_ready     (itq_info.ready),
    .itq_info      (itq_info.info),
    .ipr_valid     (ipr_info.valid),
    .ipr_ready     (ipr_info.ready),
    .ipr_info      (ipr_info.info),
    .dbf_valid     (dbf_info.valid),
    .dbf_ready     (dbf_info.ready),
    .dbf_info      (dbf_info.info),
    .ref_valid     (ref_part.valid),
    .ref_ready     (ref_part.ready),
    .ref_part      (ref_part.part),
    .mci_valid     (mci_part.valid),
    .mci_ready     (mci_part.ready),
    .mci_part      (mci_part.part),
    .colr_req_valid(col_rd.req_valid),
    .colr_req_ready(col_rd.req_ready),
    .colr_rsp_valid(col_rd.rsp_valid),
    .colr_rsp_last (col_rd.rsp_last),
    .colr_done     (pic.col_rd_done),
    .colr_count    (u_colr.count),
    .colr_beats    (u_colr.ent_beats),
    .colr_need     (col_need),
    .colr_need_pair(col_pair),
    .colr_need_addr(col_addr),
    .colr_need_slot(col_slot),
    .colr_rec_valid(col_valid),
    .colr_rec      (col_rec),
    .colr_st_valid (u_colr.st_valid),
    .colr_st_addr  (u_colr.st_addr),
    .colr_st_slot  (u_colr.st_slot),
    .concealed_mbs (pic.concealed_mbs),
    .marker_valid  (marker_valid),
    .marker_busy   (marker_busy)
);

bind ids_mbp ids_mbp_ctl_chk u_mbp_ctl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pic_start    (pic.start),
    .params       (pic.params),
    .tok_valid    (tok_valid),
    .tok_ready    (tok_ready),
    .tok          (tok),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .engine_idle  (eng_idle),
    .res_valid    (res_valid),
    .res_ready    (res_ready),
    .release_valid(release_valid),
    .release_bank (release_bank),
    .marker_valid (marker_valid),
    .marker_bank  (marker_bank),
    .marker_last  (marker_last),
    .marker_busy  (marker_busy)
);

bind ids_mbp ids_rd_if_chk u_mbp_col_rd_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(col_rd.req_valid),
    .req_ready(col_rd.req_ready),
    .req_addr (col_rd.req_addr),
    .req_len  (col_rd.req_len),
    .req_tag  (col_rd.req_tag),
    .rsp_valid(col_rd.rsp_valid),
    .rsp_last (col_rd.rsp_last),
    .rsp_tag  (col_rd.rsp_tag)
);

bind ids_mbp ids_wr_if_chk u_mbp_col_wr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(col_wr.req_valid),
    .req_ready(col_wr.req_ready),
    .req_addr (col_wr.req_addr),
    .req_len  (col_wr.req_len),
    .req_tag  (col_wr.req_tag),
    .dat_valid(col_wr.dat_valid),
    .dat_ready(col_wr.dat_ready),
    .dat_data (col_wr.dat_data),
    .dat_strb (col_wr.dat_strb),
    .dat_last (col_wr.dat_last),
    .rsp_valid(col_wr.rsp_valid),
    .rsp_tag  (col_wr.rsp_tag)
);
