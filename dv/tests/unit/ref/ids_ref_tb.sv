// ============================================================================
// ids_ref_tb.sv : flat-port wrapper of ids_ref for the unit test
// ============================================================================

module ids_ref_tb
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Picture
    input  logic                   pic_start,
    input  logic     [   MB_X_W:0] width_mbs,
    input  logic     [   MB_Y_W:0] height_mbs,
    input  logic     [PITCH_W-1:0] pitch,
    input  logic     [ ADDR_W-1:0] luma_base  [NUM_SLOTS],
    input  logic     [ ADDR_W-1:0] chroma_base[NUM_SLOTS],
    output err_vec_t               ref_err,

    // Partitions
    input  logic              part_valid,
    output logic              part_ready,
    input  logic [MB_X_W-1:0] part_mb_x,
    input  logic [MB_Y_W-1:0] part_mb_y,
    input  logic              part_field,
    input  logic              part_bottom,
    input  logic [       1:0] part_x4,
    input  logic [       1:0] part_y4,
    input  logic [       2:0] part_w4,
    input  logic [       2:0] part_h4,
    input  logic [       1:0] part_pred,
    input  logic [SLOT_W-1:0] part_slot0,
    input  logic [SLOT_W-1:0] part_slot1,
    input  logic [       1:0] part_parity,
    input  logic [  MV_W-1:0] part_mv0x,
    input  logic [  MV_W-1:0] part_mv0y,
    input  logic [  MV_W-1:0] part_mv1x,
    input  logic [  MV_W-1:0] part_mv1y,
    input  logic              part_conceal,

    // Memory
    output logic                  req_valid,
    input  logic                  req_ready,
    output logic [    ADDR_W-1:0] req_addr,
    output logic [           3:0] req_len,
    output logic [           4:0] req_tag,
    input  logic                  rsp_valid,
    input  logic [AXI_DATA_W-1:0] rsp_data,
    input  logic                  rsp_last,
    input  logic                  rsp_err,
    input  logic [           4:0] rsp_tag,

    // Window rows
    output logic           pix_valid,
    input  logic           pix_ready,
    output ref_row_t [1:0] pix_rows,
    output logic           pix_two,
    output logic           pix_last,

    // Checker counters
    output logic [63:0] bytes_picture,
    output logic [63:0] bytes_total
);

  ids_pic_if pic ();
  ids_mvpart_if part ();
  ids_rd_if rd ();
  ids_refpix_if pix ();

  // ==========================================================================
  // Picture context
  // ==========================================================================
  always_comb begin
    pic.start             = pic_start;
    pic.active            = 1'b1;
    pic.params            = '0;
    pic.params.width_mbs  = width_mbs;
    pic.params.height_mbs = height_mbs;
    pic.params.pitch      = pitch;
    pic.scaling           = '0;
    pic.desc              = '0;
    pic.quiesce           = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pic.dpb[s]             = '0;
      pic.dpb[s].valid       = 1'b1;
      pic.dpb[s].luma_base   = luma_base[s];
      pic.dpb[s].chroma_base = chroma_base[s];
    end
  end

  assign ref_err = pic.ref_err;

  // ==========================================================================
  // Partitions
  // ==========================================================================
  always_comb begin
    part.valid           = part_valid;
    part.part            = '0;
    part.part.mb_x       = part_mb_x;
    part.part.mb_y       = part_mb_y;
    part.part.field      = part_field;
    part.part.bottom     = part_bottom;
    part.part.x4         = part_x4;
    part.part.y4         = part_y4;
    part.part.w4         = part_w4;
    part.part.h4         = part_h4;
    part.part.pred       = part_pred;
    part.part.slot[0]    = part_slot0;
    part.part.slot[1]    = part_slot1;
    part.part.ref_parity = part_parity;
    part.part.mv[0][0]   = part_mv0x;
    part.part.mv[0][1]   = part_mv0y;
    part.part.mv[1][0]   = part_mv1x;
    part.part.mv[1][1]   = part_mv1y;
    part.part.conceal    = part_conceal;
  end

  assign part_ready   = part.ready;

  // ==========================================================================
  // Memory and rows
  // ==========================================================================
  assign req_valid    = rd.req_valid;
  assign req_addr     = rd.req_addr;
  assign req_len      = rd.req_len;
  assign req_tag      = rd.req_tag;
  assign rd.req_ready = req_ready;
  assign rd.rsp_valid = rsp_valid;
  assign rd.rsp_data  = rsp_data;
  assign rd.rsp_last  = rsp_last;
  assign rd.rsp_err   = rsp_err;
  assign rd.rsp_tag   = rsp_tag;

  assign pix_valid    = pix.valid;
  assign pix_rows     = pix.rows;
  assign pix_two      = pix.two;
  assign pix_last     = pix.last;
  assign pix.ready    = pix_ready;

  ids_ref #(
      .SMALL(SMALL)
  ) u_ref (
      .clk  (clk),
      .rst_n(rst_n),
      .pic  (pic.cache),
      .part (part.dst),
      .rd   (rd.client),
      .pix  (pix.src)
  );

  assign bytes_picture = u_ref.u_ids_ref_chk.bytes_picture;
  assign bytes_total   = u_ref.u_ids_ref_chk.bytes_total;

endmodule
