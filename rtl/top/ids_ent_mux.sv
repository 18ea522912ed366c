// ============================================================================
// ids_ent_mux.sv : steers the front-end ports to CAVLC or CABAC
// ============================================================================

module ids_ent_mux
  import ids_pkg::*;
(
    ids_pic_if.ent    pic,
    ids_bits_if.ent   bits,
    ids_mbsyn_if.src  syn,
    ids_nbctx_if.ent  nb,
    ids_coef_if.ent   coef,
    ids_bits_if.bsr   cavlc_bits,
    ids_mbsyn_if.dst  cavlc_syn,
    ids_nbctx_if.mbp  cavlc_nb,
    ids_coef_if.itq   cavlc_coef,
    input  err_vec_t  cavlc_err,
    ids_bits_if.bsr   cabac_bits,
    ids_mbsyn_if.dst  cabac_syn,
    ids_nbctx_if.mbp  cabac_nb,
    ids_coef_if.itq   cabac_coef,
    input  err_vec_t  cabac_err
);

  // The selection is static for a picture, so it needs no register.
  logic use_cabac;
  assign use_cabac             = pic.params.entropy_coding_mode;

  assign pic.ent_err           = cavlc_err | cabac_err;

  // ==========================================================================
  // Bit window
  // ==========================================================================
  assign cavlc_bits.start      = bits.start && !use_cabac;
  assign cavlc_bits.hdr        = bits.hdr;
  assign cavlc_bits.valid      = bits.valid && !use_cabac;
  assign cavlc_bits.window     = bits.window;
  assign cavlc_bits.avail      = bits.avail;
  assign cavlc_bits.byte_phase = bits.byte_phase;
  assign cavlc_bits.pic_end    = bits.pic_end && !use_cabac;

  assign cabac_bits.start      = bits.start && use_cabac;
  assign cabac_bits.hdr        = bits.hdr;
  assign cabac_bits.valid      = bits.valid && use_cabac;
  assign cabac_bits.window     = bits.window;
  assign cabac_bits.avail      = bits.avail;
  assign cabac_bits.byte_phase = bits.byte_phase;
  assign cabac_bits.pic_end    = bits.pic_end && use_cabac;

  assign bits.advance          = use_cabac ? cabac_bits.advance : cavlc_bits.advance;
  assign bits.advance_len      = use_cabac ? cabac_bits.advance_len : cavlc_bits.advance_len;
  assign bits.done             = use_cabac ? cabac_bits.done : cavlc_bits.done;
  assign bits.done_err         = use_cabac ? cabac_bits.done_err : cavlc_bits.done_err;

  // ==========================================================================
  // Syntax records
  // ==========================================================================
  assign syn.valid             = use_cabac ? cabac_syn.valid : cavlc_syn.valid;
  assign syn.kind              = use_cabac ? cabac_syn.kind : cavlc_syn.kind;
  assign syn.mb                = use_cabac ? cabac_syn.mb : cavlc_syn.mb;
  assign syn.hdr               = use_cabac ? cabac_syn.hdr : cavlc_syn.hdr;
  assign syn.err               = use_cabac ? cabac_syn.err : cavlc_syn.err;
  assign syn.next_mb           = use_cabac ? cabac_syn.next_mb : cavlc_syn.next_mb;
  assign cavlc_syn.ready       = syn.ready && !use_cabac;
  assign cabac_syn.ready       = syn.ready && use_cabac;

  // ==========================================================================
  // Neighbour context
  // ==========================================================================
  assign nb.req_valid          = use_cabac ? cabac_nb.req_valid : cavlc_nb.req_valid;
  assign nb.req_mb_addr        = use_cabac ? cabac_nb.req_mb_addr : cavlc_nb.req_mb_addr;
  assign nb.req_field          = use_cabac ? cabac_nb.req_field : cavlc_nb.req_field;
  assign cavlc_nb.req_ready    = nb.req_ready && !use_cabac;
  assign cabac_nb.req_ready    = nb.req_ready && use_cabac;
  assign cavlc_nb.rsp_valid    = nb.rsp_valid && !use_cabac;
  assign cabac_nb.rsp_valid    = nb.rsp_valid && use_cabac;
  assign cavlc_nb.rsp          = nb.rsp;
  assign cabac_nb.rsp          = nb.rsp;

  // ==========================================================================
  // Residual buffer writes
  // ==========================================================================
  assign coef.wr_valid         = use_cabac ? cabac_coef.wr_valid : cavlc_coef.wr_valid;
  assign coef.wr_chunk         = use_cabac ? cabac_coef.wr_chunk : cavlc_coef.wr_chunk;
  assign coef.wr_data          = use_cabac ? cabac_coef.wr_data : cavlc_coef.wr_data;
  assign coef.commit           = use_cabac ? cabac_coef.commit : cavlc_coef.commit;
  assign coef.commit_mask      = use_cabac ? cabac_coef.commit_mask : cavlc_coef.commit_mask;
  assign coef.commit_pcm       = use_cabac ? cabac_coef.commit_pcm : cavlc_coef.commit_pcm;
  assign coef.discard          = use_cabac ? cabac_coef.discard : cavlc_coef.discard;
  assign cavlc_coef.wr_ready   = coef.wr_ready && !use_cabac;
  assign cabac_coef.wr_ready   = coef.wr_ready && use_cabac;

endmodule
