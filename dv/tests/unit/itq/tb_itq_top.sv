// ============================================================================
// tb_itq_top.sv : flat-port wrapper of ids_itq for the C++ testbench
// ============================================================================

module tb_itq_top
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic     clk,
    input logic     rst_n,
    input scaling_t scaling,

    // Residual buffer writes
    input  logic                      wr_valid,
    output logic                      wr_ready,
    input  logic        [CHUNK_W-1:0] wr_chunk,
    input  chunk_t                    wr_data,
    input  logic                      commit,
    input  chunk_mask_t               commit_mask,
    input  logic                      commit_pcm,
    input  logic                      discard,

    // Macroblock records
    input  logic                 info_valid,
    output logic                 info_ready,
    input  logic [MB_ADDR_W-1:0] info_mb_addr,
    input  logic [          2:0] info_mb_class,
    input  logic                 info_field,
    input  logic                 info_intra,
    input  logic                 info_transform_8x8,
    input  logic [          5:0] info_qp_y,
    input  logic [          5:0] info_qp_cb,
    input  logic [          5:0] info_qp_cr,
    input  logic                 info_resid,

    // Residual blocks
    output logic                     resid_valid,
    input  logic                     resid_ready,
    output logic     [MB_ADDR_W-1:0] resid_mb_addr,
    output logic     [    BLK_W-1:0] resid_blk,
    output logic                     resid_coded,
    output logic                     resid_pcm,
    output blk_res_t                 resid_res,

    output logic range_err
);

  ids_pic_if pic ();
  ids_coef_if coef ();
  ids_mbinfo_if info ();
  ids_resid_if resid ();

  assign pic.start        = 1'b0;
  assign pic.active       = 1'b1;
  assign pic.params       = '0;
  assign pic.scaling      = scaling;
  assign range_err        = pic.itq_err[ERR_RANGE];

  assign coef.wr_valid    = wr_valid;
  assign wr_ready         = coef.wr_ready;
  assign coef.wr_chunk    = wr_chunk;
  assign coef.wr_data     = wr_data;
  assign coef.commit      = commit;
  assign coef.commit_mask = commit_mask;
  assign coef.commit_pcm  = commit_pcm;
  assign coef.discard     = discard;

  always_comb begin
    info.info               = '0;
    info.info.mb_addr       = info_mb_addr;
    info.info.mb_class      = mb_class_e'(info_mb_class);
    info.info.field         = info_field;
    info.info.intra         = info_intra;
    info.info.transform_8x8 = info_transform_8x8;
    info.info.qp_y          = info_qp_y;
    info.info.qp_cb         = info_qp_cb;
    info.info.qp_cr         = info_qp_cr;
    info.info.resid         = info_resid;
  end
  assign info.valid    = info_valid;
  assign info_ready    = info.ready;

  assign resid_valid   = resid.valid;
  assign resid.ready   = resid_ready;
  assign resid_mb_addr = resid.mb_addr;
  assign resid_blk     = resid.blk;
  assign resid_coded   = resid.coded;
  assign resid_pcm     = resid.pcm;
  assign resid_res     = resid.res;

  ids_itq #(
      .SMALL(SMALL)
  ) u_itq (
      .clk  (clk),
      .rst_n(rst_n),
      .pic  (pic.itq),
      .coef (coef.itq),
      .info (info.dst),
      .resid(resid.src)
  );

endmodule
