// ============================================================================
// ids_mci_tb.sv : flat-port wrapper of ids_mci for the unit test
// ============================================================================

module ids_mci_tb
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic pic_start,

    // Slice tables
    input  logic             tab_valid,
    input  logic             tab_bank,
    input  logic             tab_list,
    input  logic [      3:0] tab_idx,
    input  logic             tab_long_term,
    input  logic [POC_W-1:0] tab_poc_top,
    input  logic [POC_W-1:0] tab_poc_bottom,
    input  logic [      8:0] tab_luma_weight,
    input  logic [      7:0] tab_luma_offset,
    input  logic [      8:0] tab_cb_weight,
    input  logic [      7:0] tab_cb_offset,
    input  logic [      8:0] tab_cr_weight,
    input  logic [      7:0] tab_cr_offset,
    input  logic             hdr_valid,
    input  logic             hdr_bank,
    input  logic [      1:0] hdr_slice_type,
    input  logic [      1:0] hdr_weight_mode,
    input  logic [      2:0] hdr_luma_log2_wd,
    input  logic [      2:0] hdr_chroma_log2_wd,
    input  logic [POC_W-1:0] hdr_poc_top,
    input  logic [POC_W-1:0] hdr_poc_bottom,
    output logic             mci_release,
    output logic             mci_release_bank,

    // Partitions
    input  logic                 part_valid,
    output logic                 part_ready,
    input  logic [MB_ADDR_W-1:0] part_mb_addr,
    input  logic                 part_field,
    input  logic                 part_bottom,
    input  logic [          1:0] part_x4,
    input  logic [          1:0] part_y4,
    input  logic [          2:0] part_w4,
    input  logic [          2:0] part_h4,
    input  logic [          1:0] part_pred,
    input  logic [REF_IDX_W-1:0] part_ref_idx0,
    input  logic [REF_IDX_W-1:0] part_ref_idx1,
    input  logic [          1:0] part_parity,
    input  logic [     MV_W-1:0] part_mv0x,
    input  logic [     MV_W-1:0] part_mv0y,
    input  logic [     MV_W-1:0] part_mv1x,
    input  logic [     MV_W-1:0] part_mv1y,
    input  logic                 part_bank,
    input  logic                 part_conceal,
    input  logic                 part_mb_last,
    input  logic                 part_pic_last,

    // Window rows
    input  logic           pix_valid,
    output logic           pix_ready,
    input  ref_row_t [1:0] pix_rows,
    input  logic           pix_two,
    input  logic           pix_last,

    // Prediction blocks
    output logic                     pred_valid,
    input  logic                     pred_ready,
    output logic     [MB_ADDR_W-1:0] pred_mb_addr,
    output logic     [    BLK_W-1:0] pred_blk,
    output blk_pix_t                 pred_pix
);

  ids_pic_if pic ();
  ids_slice_if slice ();
  ids_mvpart_if part ();
  ids_refpix_if ref_pix ();
  ids_pred_if pred ();

  always_comb begin
    pic.start   = pic_start;
    pic.active  = 1'b1;
    pic.params  = '0;
    pic.scaling = '0;
    pic.desc    = '0;
    pic.dpb     = '0;
    pic.quiesce = 1'b0;
  end

  // ==========================================================================
  // Slice tables
  // ==========================================================================
  always_comb begin
    slice.tab_valid             = tab_valid;
    slice.tab_bank              = tab_bank;
    slice.tab_list              = tab_list;
    slice.tab_idx               = tab_idx;
    slice.tab_entry             = '0;
    slice.tab_entry.valid       = 1'b1;
    slice.tab_entry.long_term   = tab_long_term;
    slice.tab_entry.poc_top     = tab_poc_top;
    slice.tab_entry.poc_bottom  = tab_poc_bottom;
    slice.tab_entry.luma_weight = tab_luma_weight;
    slice.tab_entry.luma_offset = tab_luma_offset;
    slice.tab_entry.cb_weight   = tab_cb_weight;
    slice.tab_entry.cb_offset   = tab_cb_offset;
    slice.tab_entry.cr_weight   = tab_cr_weight;
    slice.tab_entry.cr_offset   = tab_cr_offset;
    slice.hdr_valid             = hdr_valid;
    slice.hdr                   = '0;
    slice.hdr.bank              = hdr_bank;
    slice.hdr.slice_type        = slice_type_e'(hdr_slice_type);
    slice.hdr.weight_mode       = weight_mode_e'(hdr_weight_mode);
    slice.hdr.luma_log2_wd      = hdr_luma_log2_wd;
    slice.hdr.chroma_log2_wd    = hdr_chroma_log2_wd;
    slice.hdr.poc_top           = hdr_poc_top;
    slice.hdr.poc_bottom        = hdr_poc_bottom;
    slice.mbp_release           = 1'b0;
    slice.mbp_release_bank      = 1'b0;
  end

  assign mci_release      = slice.mci_release;
  assign mci_release_bank = slice.mci_release_bank;

  // ==========================================================================
  // Partitions, rows and blocks
  // ==========================================================================
  always_comb begin
    part.valid           = part_valid;
    part.part            = '0;
    part.part.mb_addr    = part_mb_addr;
    part.part.field      = part_field;
    part.part.bottom     = part_bottom;
    part.part.x4         = part_x4;
    part.part.y4         = part_y4;
    part.part.w4         = part_w4;
    part.part.h4         = part_h4;
    part.part.pred       = part_pred;
    part.part.ref_idx[0] = part_ref_idx0;
    part.part.ref_idx[1] = part_ref_idx1;
    part.part.ref_parity = part_parity;
    part.part.mv[0][0]   = part_mv0x;
    part.part.mv[0][1]   = part_mv0y;
    part.part.mv[1][0]   = part_mv1x;
    part.part.mv[1][1]   = part_mv1y;
    part.part.bank       = part_bank;
    part.part.conceal    = part_conceal;
    part.part.mb_last    = part_mb_last;
    part.part.pic_last   = part_pic_last;
  end

  assign part_ready    = part.ready;

  assign ref_pix.valid = pix_valid;
  assign ref_pix.rows  = pix_rows;
  assign ref_pix.two   = pix_two;
  assign ref_pix.last  = pix_last;
  assign pix_ready     = ref_pix.ready;

  assign pred_valid    = pred.valid;
  assign pred_mb_addr  = pred.mb_addr;
  assign pred_blk      = pred.blk;
  assign pred_pix      = pred.pix;
  assign pred.ready    = pred_ready;

  ids_mci #(
      .SMALL(SMALL)
  ) u_mci (
      .clk    (clk),
      .rst_n  (rst_n),
      .pic    (pic.user),
      .slice  (slice.mci),
      .part   (part.dst),
      .ref_pix(ref_pix.dst),
      .pred   (pred.src)
  );

endmodule
