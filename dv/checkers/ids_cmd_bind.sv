// ============================================================================
// ids_cmd_bind.sv : binds the ids_cmd checker
// ============================================================================

bind ids_cmd ids_cmd_chk u_cmd_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .irq_status     (u_regs.irq_status),
    .irq_enable     (u_regs.irq_enable),
    .queue_head     (queue_head),
    .queue_tail     (queue_tail),
    .soft_reset_req (soft_reset_req),
    .soft_reset_done(soft_reset_done),
    .core_rst_n     (core_rst_n),
    .start          (pic.start),
    .active         (pic.active),
    .slices_done    (pic.slices_done),
    .col_rd_done    (pic.col_rd_done),
    .mbp_err        (pic.mbp_err),
    .params         (pic.params),
    .desc           (pic.desc),
    .scaling        (pic.scaling),
    .dpb            (pic.dpb),
    .quiesce        (pic.quiesce),
    .idle           (pic.idle),
    .err_inc        (err_inc),
    .status_req     (wr.req_valid),
    .status_rsp     (wr.rsp_valid),
    .pic_done       (pic_done),
    .pic_count      (u_regs.pic_count),
    .pic_count_clear(u_regs.clr_pic_count)
);
