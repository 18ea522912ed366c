// ============================================================================
// ids_cabac_tb.sv : flat-port wrapper of ids_cabac for the C++ testbench
// ============================================================================

module ids_cabac_tb
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Picture start and the parameters that the decoder reads
    input logic            pic_start,
    input logic [MB_X_W:0] width_mbs,
    input logic [MB_Y_W:0] height_mbs,
    input logic            transform_8x8_mode,
    input logic            direct_8x8_inference,

    // Slice header fields
    input  logic [       SLICE_NUM_W-1:0] hdr_slice_num,
    input  logic [                   1:0] hdr_slice_type,
    input  logic [         MB_ADDR_W-1:0] hdr_first_mb,
    input  logic                          hdr_mbaff,
    input  logic [                   4:0] hdr_num_ref_l0_minus1,
    input  logic [                   4:0] hdr_num_ref_l1_minus1,
    input  logic [                   1:0] hdr_cabac_init_idc,
    input  logic [                   5:0] hdr_slice_qp,
    output logic [$bits(slice_hdr_t)-1:0] hdr_bits,

    // Bit window
    input  logic               bits_start,
    input  logic               bits_valid,
    input  logic [       63:0] bits_window,
    input  logic [        6:0] bits_avail,
    input  logic [        2:0] bits_byte_phase,
    output logic               bits_advance,
    output logic [        5:0] bits_advance_len,
    output logic               bits_done,
    output logic [NUM_ERR-1:0] bits_done_err,
    input  logic               bits_pic_end,

    // Syntax records
    output logic                          syn_valid,
    input  logic                          syn_ready,
    output logic [                   1:0] syn_kind,
    output logic [$bits(mb_syntax_t)-1:0] syn_mb,
    output logic [$bits(slice_hdr_t)-1:0] syn_hdr,
    output logic [           NUM_ERR-1:0] syn_err,
    output logic [           MB_ADDR_W:0] syn_next_mb,

    // Neighbour context
    output logic                       nb_req_valid,
    input  logic                       nb_req_ready,
    output logic [      MB_ADDR_W-1:0] nb_req_mb_addr,
    output logic                       nb_req_field,
    input  logic                       nb_rsp_valid,
    input  logic [$bits(nb_ctx_t)-1:0] nb_rsp,

    // Residual buffer
    output logic                      coef_wr_valid,
    input  logic                      coef_wr_ready,
    output logic [       CHUNK_W-1:0] coef_wr_chunk,
    output logic [$bits(chunk_t)-1:0] coef_wr_data,
    output logic                      coef_commit,
    output logic [    NUM_CHUNKS-1:0] coef_commit_mask,
    output logic                      coef_commit_pcm,
    output logic                      coef_discard,

    output logic [NUM_ERR-1:0] err,

    // Layout checks for the testbench
    output logic [15:0] mb_bits,
    output logic [15:0] nb_bits
);

  ids_pic_if pic ();
  ids_bits_if bits ();
  ids_mbsyn_if syn ();
  ids_nbctx_if nb ();
  ids_coef_if coef ();

  // ==========================================================================
  // Picture and slice context
  // ==========================================================================
  slice_hdr_t hdr;

  always_comb begin
    pic.start = pic_start;
    pic.active = 1'b1;
    pic.params = '0;
    pic.params.width_mbs = width_mbs;
    pic.params.height_mbs = height_mbs;
    pic.params.frame_mbs_only = !hdr_mbaff;
    pic.params.mbaff = hdr_mbaff;
    pic.params.direct_8x8_inference = direct_8x8_inference;
    pic.params.entropy_coding_mode = 1'b1;
    pic.params.transform_8x8_mode = transform_8x8_mode;
    pic.desc = '0;
    pic.dpb = '0;
    pic.scaling = '0;

    hdr = '0;
    hdr.slice_num = hdr_slice_num;
    hdr.slice_type = slice_type_e'(hdr_slice_type);
    hdr.first_mb = hdr_first_mb;
    hdr.mbaff_frame = hdr_mbaff;
    hdr.num_ref_idx_l0_minus1 = hdr_num_ref_l0_minus1;
    hdr.num_ref_idx_l1_minus1 = hdr_num_ref_l1_minus1;
    hdr.cabac_init_idc = hdr_cabac_init_idc;
    hdr.slice_qp = hdr_slice_qp;
  end

  assign hdr_bits = hdr;

  // ==========================================================================
  // Ports
  // ==========================================================================
  assign bits.start = bits_start;
  assign bits.hdr = hdr;
  assign bits.valid = bits_valid;
  assign bits.window = bits_window;
  assign bits.avail = bits_avail;
  assign bits.byte_phase = bits_byte_phase;
  assign bits.pic_end = bits_pic_end;
  assign bits_advance = bits.advance;
  assign bits_advance_len = bits.advance_len;
  assign bits_done = bits.done;
  assign bits_done_err = bits.done_err;

  assign syn_valid = syn.valid;
  assign syn.ready = syn_ready;
  assign syn_kind = syn.kind;
  assign syn_mb = syn.mb;
  assign syn_hdr = syn.hdr;
  assign syn_err = syn.err;
  assign syn_next_mb = syn.next_mb;

  assign nb_req_valid = nb.req_valid;
  assign nb.req_ready = nb_req_ready;
  assign nb_req_mb_addr = nb.req_mb_addr;
  assign nb_req_field = nb.req_field;
  assign nb.rsp_valid = nb_rsp_valid;
  assign nb.rsp = nb_rsp;

  assign coef_wr_valid = coef.wr_valid;
  assign coef.wr_ready = coef_wr_ready;
  assign coef_wr_chunk = coef.wr_chunk;
  assign coef_wr_data = coef.wr_data;
  assign coef_commit = coef.commit;
  assign coef_commit_mask = coef.commit_mask;
  assign coef_commit_pcm = coef.commit_pcm;
  assign coef_discard = coef.discard;

  assign mb_bits = 16'($bits(mb_syntax_t));
  assign nb_bits = 16'($bits(nb_ctx_t));

  ids_cabac #(
      .SMALL(SMALL)
  ) u_dut (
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
