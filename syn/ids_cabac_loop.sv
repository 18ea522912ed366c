// ============================================================================
// ids_cabac_loop.sv : CABAC engine and bit window layout block
// ============================================================================

// The bit window loop runs from the CABAC engine through the entropy mux to
// the window of the bitstream reader and back within one cycle, so the layout
// block holds all three. The picture context is split into one port per
// modport, because the block boundary needs a direction for every signal.
module ids_cabac_loop
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
          ids_pic_if.bsr   pic_bsr,
          ids_pic_if.user  pic_cabac,
          ids_pic_if.ent   pic_mux,
          ids_rd_if.client rd,
          ids_slice_if.bsr slice,
          ids_mbsyn_if.src syn,
          ids_nbctx_if.ent nb,
          ids_coef_if.ent  coef,
          ids_bits_if.bsr  cavlc_bits,
          ids_mbsyn_if.dst cavlc_syn,
          ids_nbctx_if.mbp cavlc_nb,
          ids_coef_if.itq  cavlc_coef,
    input err_vec_t        cavlc_err
);

  ids_bits_if bits ();
  ids_bits_if cabac_bits ();
  ids_mbsyn_if cabac_syn ();
  ids_nbctx_if cabac_nb ();
  ids_coef_if cabac_coef ();

  err_vec_t cabac_err;

  ids_bsr #(
      .SMALL(SMALL)
  ) u_bsr (
      .clk  (clk),
      .rst_n(rst_n),
      .pic  (pic_bsr),
      .rd   (rd),
      .bits (bits.bsr),
      .slice(slice)
  );

  ids_cabac #(
      .SMALL(SMALL)
  ) u_cabac (
      .clk  (clk),
      .rst_n(rst_n),
      .pic  (pic_cabac),
      .bits (cabac_bits.ent),
      .syn  (cabac_syn.src),
      .nb   (cabac_nb.ent),
      .coef (cabac_coef.ent),
      .err  (cabac_err)
  );

  ids_ent_mux u_ent_mux (
      .pic       (pic_mux),
      .bits      (bits.ent),
      .syn       (syn),
      .nb        (nb),
      .coef      (coef),
      .cavlc_bits(cavlc_bits),
      .cavlc_syn (cavlc_syn),
      .cavlc_nb  (cavlc_nb),
      .cavlc_coef(cavlc_coef),
      .cavlc_err (cavlc_err),
      .cabac_bits(cabac_bits.bsr),
      .cabac_syn (cabac_syn.dst),
      .cabac_nb  (cabac_nb.mbp),
      .cabac_coef(cabac_coef.itq),
      .cabac_err (cabac_err)
  );

endmodule
