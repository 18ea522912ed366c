// ============================================================================
// ids_spill_bind.sv : binds the line store and spill engine checkers
// ============================================================================

bind ids_line_store ids_line_store_chk #(
    .SMALL(SMALL)
) u_line_store_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pic_start(pic_start),
    .width    (width),
    .wr_en    (wr_en),
    .wr_col   (wr_col),
    .wr_ready (wr_ready),
    .rd_en    (rd_en),
    .rd_ready (rd_ready),
    .put_valid(spill.put_valid),
    .put_recs (spill.put_recs)
);

bind ids_axi_spill ids_axi_spill_chk #(
    .SMALL(SMALL)
) u_axi_spill_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pic_start   (pic_start),
    .spill_on    (spill_on),
    .width       (width),
    .wr_lin      (wr_lin),
    .acked       (acked),
    .rd_lin      (rd_lin),
    .filled      (filled),
    .credit      (credit),
    .rd_req_valid(rd.req_valid),
    .rd_req_ready(rd.req_ready),
    .rd_req_addr (rd.req_addr),
    .rd_req_len  (rd.req_len),
    .rd_req_tag  (rd.req_tag),
    .wr_req_valid(wr.req_valid),
    .wr_req_ready(wr.req_ready),
    .wr_req_addr (wr.req_addr),
    .wr_req_len  (wr.req_len),
    .wr_req_tag  (wr.req_tag)
);
