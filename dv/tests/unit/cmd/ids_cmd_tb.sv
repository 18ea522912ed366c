// ============================================================================
// ids_cmd_tb.sv : flat-port wrapper of ids_cmd for the unit testbench
// ============================================================================

module ids_cmd_tb
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,
    output logic                  core_rst_n,

    // Read server
    output logic                  rd_req_valid,
    input  logic                  rd_req_ready,
    output logic [    ADDR_W-1:0] rd_req_addr,
    output logic [           3:0] rd_req_len,
    output logic [           4:0] rd_req_tag,
    input  logic                  rd_rsp_valid,
    input  logic [AXI_DATA_W-1:0] rd_rsp_data,
    input  logic                  rd_rsp_last,
    input  logic                  rd_rsp_err,
    input  logic [           4:0] rd_rsp_tag,

    // Write server
    output logic                  wr_req_valid,
    input  logic                  wr_req_ready,
    output logic [    ADDR_W-1:0] wr_req_addr,
    output logic [           3:0] wr_req_len,
    output logic [           4:0] wr_req_tag,
    output logic                  wr_dat_valid,
    input  logic                  wr_dat_ready,
    output logic [AXI_DATA_W-1:0] wr_dat_data,
    output logic [AXI_STRB_W-1:0] wr_dat_strb,
    output logic                  wr_dat_last,
    input  logic                  wr_rsp_valid,
    input  logic                  wr_rsp_err,
    input  logic [           4:0] wr_rsp_tag,

    // Picture context
    output logic                                   start,
    output logic                                   active,
    output logic                                   quiesce,
    output logic [        $bits(pic_params_t)-1:0] params_bits,
    output logic [              $bits(desc_t)-1:0] desc_bits,
    output logic [           $bits(scaling_t)-1:0] scaling_bits,
    output logic [NUM_SLOTS*$bits(dpb_slot_t)-1:0] dpb_bits,

    // Unit reports
    input logic                 fe_done,
    input logic                 col_done,
    input logic                 col_rd_done,
    input logic                 wb_done,
    input logic                 slices_done,
    input logic                 idle,
    input logic [         31:0] poc_top,
    input logic [         31:0] poc_bottom,
    input logic [         15:0] frame_num,
    input logic [          1:0] nal_ref_idc,
    input logic                 idr,
    input logic [         15:0] slice_count,
    input logic [          7:0] marking_flags,
    input logic [          3:0] mmco_count,
    input logic [         35:0] mmco_op,
    input logic [        383:0] mmco_arg0,
    input logic [         95:0] mmco_arg1,
    input logic [6*NUM_ERR-1:0] unit_err,
    input logic [  MB_ADDR_W:0] concealed_mbs
);

  ids_pic_if pic ();
  ids_rd_if rd ();
  ids_wr_if wr ();

  // ==========================================================================
  // Picture interface
  // ==========================================================================
  assign start             = pic.start;
  assign active            = pic.active;
  assign quiesce           = pic.quiesce;
  assign params_bits       = pic.params;
  assign desc_bits         = pic.desc;
  assign scaling_bits      = pic.scaling;
  assign dpb_bits          = pic.dpb;
  assign pic.fe_done       = fe_done;
  assign pic.col_done      = col_done;
  assign pic.col_rd_done   = col_rd_done;
  assign pic.wb_done       = wb_done;
  assign pic.slices_done   = slices_done;
  assign pic.idle          = idle;
  assign pic.poc_top       = poc_top;
  assign pic.poc_bottom    = poc_bottom;
  assign pic.frame_num     = frame_num;
  assign pic.nal_ref_idc   = nal_ref_idc;
  assign pic.idr           = idr;
  assign pic.slice_count   = slice_count;
  assign pic.marking_flags = marking_flags;
  assign pic.mmco_count    = mmco_count;
  assign pic.mmco_op       = mmco_op;
  assign pic.mmco_arg0     = mmco_arg0;
  assign pic.mmco_arg1     = mmco_arg1;
  assign pic.bsr_err       = unit_err[0*NUM_ERR+:NUM_ERR];
  assign pic.ent_err       = unit_err[1*NUM_ERR+:NUM_ERR];
  assign pic.mbp_err       = unit_err[2*NUM_ERR+:NUM_ERR];
  assign pic.itq_err       = unit_err[3*NUM_ERR+:NUM_ERR];
  assign pic.ref_err       = unit_err[4*NUM_ERR+:NUM_ERR];
  assign pic.axi_err       = unit_err[5*NUM_ERR+:NUM_ERR];
  assign pic.concealed_mbs = concealed_mbs;

  // ==========================================================================
  // Memory ports
  // ==========================================================================
  assign rd_req_valid      = rd.req_valid;
  assign rd_req_addr       = rd.req_addr;
  assign rd_req_len        = rd.req_len;
  assign rd_req_tag        = rd.req_tag;
  assign rd.req_ready      = rd_req_ready;
  assign rd.rsp_valid      = rd_rsp_valid;
  assign rd.rsp_data       = rd_rsp_data;
  assign rd.rsp_last       = rd_rsp_last;
  assign rd.rsp_err        = rd_rsp_err;
  assign rd.rsp_tag        = rd_rsp_tag;

  assign wr_req_valid      = wr.req_valid;
  assign wr_req_addr       = wr.req_addr;
  assign wr_req_len        = wr.req_len;
  assign wr_req_tag        = wr.req_tag;
  assign wr.req_ready      = wr_req_ready;
  assign wr_dat_valid      = wr.dat_valid;
  assign wr_dat_data       = wr.dat_data;
  assign wr_dat_strb       = wr.dat_strb;
  assign wr_dat_last       = wr.dat_last;
  assign wr.dat_ready      = wr_dat_ready;
  assign wr.rsp_valid      = wr_rsp_valid;
  assign wr.rsp_err        = wr_rsp_err;
  assign wr.rsp_tag        = wr_rsp_tag;

  // ==========================================================================
  // Design under test and port contracts
  // ==========================================================================
  ids_cmd #(
      .SMALL(SMALL)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     ('0),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .core_rst_n(core_rst_n),
      .pic       (pic.cmd),
      .rd        (rd.client),
      .wr        (wr.client)
  );

  ids_rd_if_chk u_rd_chk (
      .clk      (clk),
      .rst_n    (rst_n && core_rst_n),
      .req_valid(rd.req_valid),
      .req_ready(rd.req_ready),
      .req_addr (rd.req_addr),
      .req_len  (rd.req_len),
      .req_tag  (rd.req_tag),
      .rsp_valid(rd.rsp_valid),
      .rsp_last (rd.rsp_last),
      .rsp_tag  (rd.rsp_tag)
  );

  ids_wr_if_chk u_wr_chk (
      .clk      (clk),
      .rst_n    (rst_n && core_rst_n),
      .req_valid(wr.req_valid),
      .req_ready(wr.req_ready),
      .req_addr (wr.req_addr),
      .req_len  (wr.req_len),
      .req_tag  (wr.req_tag),
      .dat_valid(wr.dat_valid),
      .dat_ready(wr.dat_ready),
      .dat_data (wr.dat_data),
      .dat_strb (wr.dat_strb),
      .dat_last (wr.dat_last),
      .rsp_valid(wr.rsp_valid),
      .rsp_tag  (wr.rsp_tag)
  );

endmodule
