// ============================================================================
// tb_ipr.sv : flat-port wrapper of ids_ipr for the unit test
// ============================================================================

module tb_ipr
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 mbaff,
    input  logic                 info_valid,
    output logic                 info_ready,
    input  logic [MB_ADDR_W-1:0] info_mb_addr,
    input  logic [   MB_X_W-1:0] info_mb_x,
    input  logic [   MB_Y_W-1:0] info_mb_y,
    input  logic                 info_field,
    input  logic                 info_bottom,
    input  logic [          2:0] info_mb_class,
    input  logic                 info_intra,
    input  logic                 info_transform_8x8,
    input  logic [         63:0] info_intra_mode,
    input  logic [          1:0] info_i16_mode,
    input  logic [          1:0] info_chroma_mode,
    input  logic                 info_resid,
    input  logic                 info_last,
    input  logic [          6:0] info_avail,
    input  logic                 resid_valid,
    output logic                 resid_ready,
    input  logic [MB_ADDR_W-1:0] resid_mb_addr,
    input  logic [    BLK_W-1:0] resid_blk,
    input  logic                 resid_coded,
    input  logic                 resid_pcm,
    input  logic [        255:0] resid_res,
    input  logic                 pred_valid,
    output logic                 pred_ready,
    input  logic [MB_ADDR_W-1:0] pred_mb_addr,
    input  logic [    BLK_W-1:0] pred_blk,
    input  logic [        127:0] pred_pix,
    output logic                 recon_valid,
    input  logic                 recon_ready,
    output logic [MB_ADDR_W-1:0] recon_mb_addr,
    output logic [    BLK_W-1:0] recon_blk,
    output logic [        127:0] recon_pix
);

  ids_pic_if pic ();
  ids_mbinfo_if info ();
  ids_resid_if resid ();
  ids_pred_if pred ();
  ids_recon_if recon ();

  // Picture context
  assign pic.start  = 1'b0;
  assign pic.active = 1'b1;
  always_comb begin
    pic.params       = '0;
    pic.params.mbaff = mbaff;
  end
  assign pic.scaling = '0;
  assign pic.desc    = '0;
  assign pic.dpb     = '0;

  // Macroblock records
  always_comb begin
    info.info               = '0;
    info.info.mb_addr       = info_mb_addr;
    info.info.mb_x          = info_mb_x;
    info.info.mb_y          = info_mb_y;
    info.info.field         = info_field;
    info.info.bottom        = info_bottom;
    info.info.mb_class      = mb_class_e'(info_mb_class);
    info.info.intra         = info_intra;
    info.info.transform_8x8 = info_transform_8x8;
    info.info.intra_mode    = info_intra_mode;
    info.info.i16_mode      = info_i16_mode;
    info.info.chroma_mode   = info_chroma_mode;
    info.info.resid         = info_resid;
    info.info.last          = info_last;
    info.info.avail.a_top   = info_avail[0];
    info.info.avail.a_bot   = info_avail[4];
    info.info.avail.b       = info_avail[1];
    info.info.avail.c       = info_avail[2];
    info.info.avail.d       = info_avail[3];
    info.info.avail.a_field = info_avail[5];
    info.info.avail.b_field = info_avail[6];
  end
  assign info.valid    = info_valid;
  assign info_ready    = info.ready;

  // Residual and prediction blocks
  assign resid.valid   = resid_valid;
  assign resid_ready   = resid.ready;
  assign resid.mb_addr = resid_mb_addr;
  assign resid.blk     = resid_blk;
  assign resid.coded   = resid_coded;
  assign resid.pcm     = resid_pcm;
  assign resid.res     = resid_res;
  assign pred.valid    = pred_valid;
  assign pred_ready    = pred.ready;
  assign pred.mb_addr  = pred_mb_addr;
  assign pred.blk      = pred_blk;
  assign pred.pix      = pred_pix;

  // Reconstructed blocks
  assign recon_valid   = recon.valid;
  assign recon.ready   = recon_ready;
  assign recon_mb_addr = recon.mb_addr;
  assign recon_blk     = recon.blk;
  assign recon_pix     = recon.pix;

  // Pictures of the unit test fit the window, so nothing is spilled.
  ids_spill_if spill ();

  assign spill.put_ready  = 1'b0;
  assign spill.fill_valid = 1'b0;
  assign spill.fill_data  = '0;

  ids_ipr #(
      .SMALL(SMALL)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .pic  (pic.user),
      .info (info.dst),
      .resid(resid.dst),
      .pred (pred.dst),
      .recon(recon.src),
      .spill(spill.store)
  );

endmodule
