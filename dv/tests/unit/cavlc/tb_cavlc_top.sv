// ============================================================================
// tb_cavlc_top.sv : flat-port wrapper of ids_cavlc for the C++ testbench
// ============================================================================

module tb_cavlc_top
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Picture and slice parameters
    input logic [     MB_X_W:0] width_mbs,
    input logic [     MB_Y_W:0] height_mbs,
    input logic                 transform_8x8_mode,
    input logic                 direct_8x8_inference,
    input logic [          1:0] slice_type,
    input logic [MB_ADDR_W-1:0] first_mb,
    input logic                 mbaff_frame,
    input logic [          4:0] num_ref_l0_minus1,
    input logic [          4:0] num_ref_l1_minus1,

    // Bit window
    input  logic            pic_start,
    input  logic            bits_start,
    input  logic            bits_valid,
    input  logic     [63:0] bits_window,
    input  logic     [ 6:0] bits_avail,
    input  logic     [ 2:0] bits_byte_phase,
    input  logic            bits_pic_end,
    output logic            bits_advance,
    output logic     [ 5:0] bits_advance_len,
    output logic            bits_done,
    output err_vec_t        bits_done_err,

    // Syntax records, fields of mb_syntax_t
    output logic                                                    syn_valid,
    input  logic                                                    syn_ready,
    output logic     [          1:0]                                syn_kind,
    output err_vec_t                                                syn_err,
    output logic     [  MB_ADDR_W:0]                                syn_next_mb,
    output logic     [MB_ADDR_W-1:0]                                mb_addr,
    output logic                                                    mb_field,
    output logic     [          2:0]                                mb_class,
    output logic     [          5:0]                                mb_type,
    output logic     [          1:0]                                mb_part,
    output logic     [          3:0][ 1:0]                          mb_part_pred,
    output logic     [          3:0][ 1:0]                          mb_sub_part,
    output logic                                                    mb_transform_8x8,
    output logic     [          1:0]                                mb_i16_mode,
    output logic     [          1:0]                                mb_chroma_mode,
    output logic     [         15:0]                                mb_prev_intra_flag,
    output logic     [         15:0][ 2:0]                          mb_rem_intra_mode,
    output logic     [          1:0][ 3:0][REF_IDX_W-1:0]           mb_ref_idx,
    output logic     [          1:0][15:0][          1:0][MV_W-1:0] mb_mvd,
    output logic     [          5:0]                                mb_cbp,
    output logic     [          6:0]                                mb_qp_delta,
    output logic                                                    mb_resid,
    output logic     [         15:0][ 4:0]                          mb_total_coeff_luma,
    output logic     [          1:0][ 3:0][          4:0]           mb_total_coeff_chroma,
    output logic     [         15:0]                                mb_cbf_luma,
    output logic     [          1:0][ 3:0]                          mb_cbf_chroma_ac,
    output logic     [          2:0]                                mb_cbf_dc,

    // Neighbour context
    output logic                           nb_req_valid,
    input  logic                           nb_req_ready,
    output logic [MB_ADDR_W-1:0]           nb_req_mb_addr,
    output logic                           nb_req_field,
    input  logic                           nb_rsp_valid,
    input  logic [          3:0]           nb_pair,            // a_avail, a_field, b_avail, b_field
    input  logic [          3:0]           nb_a_avail,
    input  logic [          3:0][4:0]      nb_a_tc,
    input  logic [          1:0][1:0]      nb_a_chroma_avail,
    input  logic [          1:0][1:0][4:0] nb_a_chroma_tc,
    input  logic [          3:0]           nb_b_avail,
    input  logic [          3:0][4:0]      nb_b_tc,
    input  logic [          1:0][1:0]      nb_b_chroma_avail,
    input  logic [          1:0][1:0][4:0] nb_b_chroma_tc,

    // Residual buffer writes
    output logic                      wr_valid,
    input  logic                      wr_ready,
    output logic        [CHUNK_W-1:0] wr_chunk,
    output chunk_t                    wr_data,
    output logic                      commit,
    output chunk_mask_t               commit_mask,
    output logic                      commit_pcm,
    output logic                      discard,

    output err_vec_t err
);

  ids_pic_if pic ();
  ids_bits_if bits ();
  ids_mbsyn_if syn ();
  ids_nbctx_if nb ();
  ids_coef_if coef ();

  always_comb begin
    pic.start                       = pic_start;
    pic.active                      = 1'b1;
    pic.params                      = '0;
    pic.params.width_mbs            = width_mbs;
    pic.params.height_mbs           = height_mbs;
    pic.params.transform_8x8_mode   = transform_8x8_mode;
    pic.params.direct_8x8_inference = direct_8x8_inference;
    pic.params.mbaff                = mbaff_frame;
  end

  always_comb begin
    bits.hdr                       = '0;
    bits.hdr.slice_type            = slice_type_e'(slice_type);
    bits.hdr.first_mb              = first_mb;
    bits.hdr.mbaff_frame           = mbaff_frame;
    bits.hdr.num_ref_idx_l0_minus1 = num_ref_l0_minus1;
    bits.hdr.num_ref_idx_l1_minus1 = num_ref_l1_minus1;
  end

  assign bits.start            = bits_start;
  assign bits.valid            = bits_valid;
  assign bits.window           = bits_window;
  assign bits.avail            = bits_avail;
  assign bits.byte_phase       = bits_byte_phase;
  assign bits.pic_end          = bits_pic_end;
  assign bits_advance          = bits.advance;
  assign bits_advance_len      = bits.advance_len;
  assign bits_done             = bits.done;
  assign bits_done_err         = bits.done_err;

  assign syn_valid             = syn.valid;
  assign syn.ready             = syn_ready;
  assign syn_kind              = syn.kind;
  assign syn_err               = syn.err;
  assign syn_next_mb           = syn.next_mb;
  assign mb_addr               = syn.mb.mb_addr;
  assign mb_field              = syn.mb.field;
  assign mb_class              = syn.mb.mb_class;
  assign mb_type               = syn.mb.mb_type;
  assign mb_part               = syn.mb.part;
  assign mb_part_pred          = syn.mb.part_pred;
  assign mb_sub_part           = syn.mb.sub_part;
  assign mb_transform_8x8      = syn.mb.transform_8x8;
  assign mb_i16_mode           = syn.mb.i16_mode;
  assign mb_chroma_mode        = syn.mb.chroma_mode;
  assign mb_prev_intra_flag    = syn.mb.prev_intra_flag;
  assign mb_rem_intra_mode     = syn.mb.rem_intra_mode;
  assign mb_ref_idx            = syn.mb.ref_idx;
  assign mb_mvd                = syn.mb.mvd;
  assign mb_cbp                = syn.mb.cbp;
  assign mb_qp_delta           = syn.mb.qp_delta;
  assign mb_resid              = syn.mb.resid;
  assign mb_total_coeff_luma   = syn.mb.total_coeff_luma;
  assign mb_total_coeff_chroma = syn.mb.total_coeff_chroma;
  assign mb_cbf_luma           = syn.mb.cbf_luma;
  assign mb_cbf_chroma_ac      = syn.mb.cbf_chroma_ac;
  assign mb_cbf_dc             = syn.mb.cbf_dc;

  assign nb_req_valid          = nb.req_valid;
  assign nb.req_ready          = nb_req_ready;
  assign nb_req_mb_addr        = nb.req_mb_addr;
  assign nb_req_field          = nb.req_field;
  assign nb.rsp_valid          = nb_rsp_valid;

  always_comb begin
    nb.rsp = '0;
    {nb.rsp.pair_a_avail, nb.rsp.pair_a_field, nb.rsp.pair_b_avail, nb.rsp.pair_b_field} = nb_pair;
    nb.rsp.edge_a.avail = nb_a_avail;
    nb.rsp.edge_a.total_coeff_luma = nb_a_tc;
    nb.rsp.edge_a.chroma_avail = nb_a_chroma_avail;
    nb.rsp.edge_a.total_coeff_chroma = nb_a_chroma_tc;
    nb.rsp.edge_b.avail = nb_b_avail;
    nb.rsp.edge_b.total_coeff_luma = nb_b_tc;
    nb.rsp.edge_b.chroma_avail = nb_b_chroma_avail;
    nb.rsp.edge_b.total_coeff_chroma = nb_b_chroma_tc;
  end

  assign wr_valid      = coef.wr_valid;
  assign coef.wr_ready = wr_ready;
  assign wr_chunk      = coef.wr_chunk;
  assign wr_data       = coef.wr_data;
  assign commit        = coef.commit;
  assign commit_mask   = coef.commit_mask;
  assign commit_pcm    = coef.commit_pcm;
  assign discard       = coef.discard;

  ids_cavlc u_cavlc (
      .clk  (clk),
      .rst_n(rst_n),
      .pic  (pic.user),
      .bits (bits.ent),
      .syn  (syn.src),
      .nb   (nb.ent),
      .coef (coef.ent),
      .err  (err)
  );

endmodule
