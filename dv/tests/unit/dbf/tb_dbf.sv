// ============================================================================
// tb_dbf.sv : flat-port wrapper of ids_dbf for the unit test
// ============================================================================

module tb_dbf
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [       MB_X_W:0] pic_width_mbs,
    input  logic [       MB_Y_W:0] pic_height_mbs,
    input  logic [            4:0] pic_cb_offset,
    input  logic [            4:0] pic_cr_offset,
    input  logic                   pic_mbaff,
    input  logic                   info_valid,
    output logic                   info_ready,
    input  logic [  MB_ADDR_W-1:0] info_mb_addr,
    input  logic [     MB_X_W-1:0] info_mb_x,
    input  logic [     MB_Y_W-1:0] info_mb_y,
    input  logic                   info_field,
    input  logic                   info_bottom,
    input  logic                   info_intra,
    input  logic                   info_transform_8x8,
    input  logic [            5:0] info_qp_y,
    input  logic [SLICE_NUM_W-1:0] info_slice_num,
    input  logic [            1:0] info_idc,
    input  logic [            4:0] info_offset_a,
    input  logic [            4:0] info_offset_b,
    input  logic [           15:0] info_nonzero,
    input  logic [           55:0] info_ref_id,
    input  logic [         1023:0] info_mv,
    input  logic                   info_last,
    input  logic                   recon_valid,
    output logic                   recon_ready,
    input  logic [  MB_ADDR_W-1:0] recon_mb_addr,
    input  logic [      BLK_W-1:0] recon_blk,
    input  logic [          127:0] recon_pix,
    output logic                   pix_valid,
    input  logic                   pix_ready,
    output logic                   pix_plane,
    output logic [     MB_X_W-1:0] pix_mb_x,
    output logic [           11:0] pix_y,
    output logic [          127:0] pix_data,
    output logic                   pix_last
);

  ids_pic_if pic ();
  ids_dbfinfo_if info ();
  ids_recon_if recon ();
  ids_pix_if pix ();

  // Picture context
  always_comb begin
    pic.params                               = '0;
    pic.params.width_mbs                     = pic_width_mbs;
    pic.params.height_mbs                    = pic_height_mbs;
    pic.params.frame_mbs_only                = !pic_mbaff;
    pic.params.mbaff                         = pic_mbaff;
    pic.params.chroma_qp_index_offset        = pic_cb_offset;
    pic.params.second_chroma_qp_index_offset = pic_cr_offset;
  end
  assign pic.start   = 1'b0;
  assign pic.active  = 1'b1;
  assign pic.scaling = '0;
  assign pic.desc    = '0;
  assign pic.dpb     = '0;

  // Deblocking records
  always_comb begin
    info.info                        = '0;
    info.info.mb_addr                = info_mb_addr;
    info.info.mb_x                   = info_mb_x;
    info.info.mb_y                   = info_mb_y;
    info.info.field                  = info_field;
    info.info.bottom                 = info_bottom;
    info.info.intra                  = info_intra;
    info.info.transform_8x8          = info_transform_8x8;
    info.info.qp_y                   = info_qp_y;
    info.info.slice_num              = info_slice_num;
    info.info.disable_deblocking_idc = info_idc;
    info.info.filter_offset_a        = info_offset_a;
    info.info.filter_offset_b        = info_offset_b;
    info.info.nonzero                = info_nonzero;
    info.info.ref_id                 = info_ref_id;
    info.info.mv                     = info_mv;
    info.info.last                   = info_last;
  end
  assign info.valid    = info_valid;
  assign info_ready    = info.ready;

  // Reconstructed blocks
  assign recon.valid   = recon_valid;
  assign recon_ready   = recon.ready;
  assign recon.mb_addr = recon_mb_addr;
  assign recon.blk     = recon_blk;
  assign recon.pix     = recon_pix;

  // Row segments
  assign pix_valid     = pix.valid;
  assign pix.ready     = pix_ready;
  assign pix_plane     = pix.plane;
  assign pix_mb_x      = pix.mb_x;
  assign pix_y         = pix.y;
  assign pix_data      = pix.data;
  assign pix_last      = pix.last;

  // Pictures of the unit test fit the window, so nothing is spilled.
  ids_spill_if spill ();

  assign spill.put_ready  = 1'b0;
  assign spill.fill_valid = 1'b0;
  assign spill.fill_data  = '0;

  ids_dbf #(
      .SMALL(SMALL)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .pic  (pic.user),
      .info (info.dst),
      .recon(recon.dst),
      .pix  (pix.src),
      .spill(spill.store)
  );

endmodule
