// ============================================================================
// ids_cabac_bind.sv : binds the CABAC decoder checker
// ============================================================================

bind ids_cabac ids_cabac_chk u_cabac_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pic_start       (pic.start),
    .bits_start      (bits.start),
    .bits_first_mb   (bits.hdr.first_mb),
    .bits_valid      (bits.valid),
    .bits_advance    (bits.advance),
    .bits_advance_len(bits.advance_len),
    .bits_done       (bits.done),
    .bits_pic_end    (bits.pic_end),
    .syn_valid       (syn.valid),
    .syn_ready       (syn.ready),
    .syn_kind        (syn.kind),
    .syn_mb          (syn.mb),
    .syn_hdr         (syn.hdr),
    .syn_err         (syn.err),
    .syn_next_mb     (syn.next_mb),
    .nb_req_valid    (nb.req_valid),
    .nb_req_ready    (nb.req_ready),
    .nb_req_mb_addr  (nb.req_mb_addr),
    .nb_req_field    (nb.req_field),
    .nb_rsp_valid    (nb.rsp_valid),
    .coef_wr_valid   (coef.wr_valid),
    .coef_wr_ready   (coef.wr_ready),
    .coef_wr_chunk   (coef.wr_chunk),
    .coef_wr_data    (coef.wr_data),
    .coef_commit     (coef.commit),
    .coef_commit_mask(coef.commit_mask),
    .coef_discard    (coef.discard),
    .mb_request      (mb_cur.bin1.valid),
    .res_request     (res_cur.bin1.valid),
    .eng_fire        (mb_fire || res_fire),
    .init_busy       (u_init.busy_q || u_init.read_q || init_valid)
);
