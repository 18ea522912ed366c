// ============================================================================
// ids_axi_tb.sv : flat-port wrapper of ids_axi for the unit testbench
// ============================================================================

module ids_axi_tb
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,

    // Picture context
    input  logic               pic_start,
    input  logic               quiesce,
    input  logic [   MB_X_W:0] width_mbs,
    input  logic [PITCH_W-1:0] pitch,
    input  logic [ ADDR_W-1:0] luma_base,
    input  logic [ ADDR_W-1:0] chroma_base,
    input  logic [ SLOT_W-1:0] cur_slot,
    output logic               wb_done,
    output logic               idle,
    output logic               axi_err,

    // Read clients, index 0 cmd, 1 bsr, 2 col, 3 ref
    input  logic [           3:0] rd_req_valid,
    output logic [           3:0] rd_req_ready,
    input  logic [    ADDR_W-1:0] rd_req_addr [4],
    input  logic [           3:0] rd_req_len  [4],
    input  logic [           4:0] rd_req_tag  [4],
    output logic [           3:0] rd_rsp_valid,
    output logic [AXI_DATA_W-1:0] rd_rsp_data [4],
    output logic [           3:0] rd_rsp_last,
    output logic [           3:0] rd_rsp_err,
    output logic [           4:0] rd_rsp_tag  [4],

    // Write clients, index 0 cmd, 1 col
    input  logic [           1:0] wr_req_valid,
    output logic [           1:0] wr_req_ready,
    input  logic [    ADDR_W-1:0] wr_req_addr [2],
    input  logic [           3:0] wr_req_len  [2],
    input  logic [           4:0] wr_req_tag  [2],
    input  logic [           1:0] wr_dat_valid,
    output logic [           1:0] wr_dat_ready,
    input  logic [AXI_DATA_W-1:0] wr_dat_data [2],
    input  logic [AXI_STRB_W-1:0] wr_dat_strb [2],
    input  logic [           1:0] wr_dat_last,
    output logic [           1:0] wr_rsp_valid,
    output logic [           1:0] wr_rsp_err,
    output logic [           4:0] wr_rsp_tag  [2],

    // Pixel segments
    input  logic                  pix_valid,
    output logic                  pix_ready,
    input  logic                  pix_plane,
    input  logic [    MB_X_W-1:0] pix_mb_x,
    input  logic [          11:0] pix_y,
    input  logic [AXI_DATA_W-1:0] pix_data,
    input  logic                  pix_last,

    // AXI4 manager
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  ids_pic_if pic ();
  ids_rd_if rd[4] ();
  ids_wr_if wr[2] ();
  ids_pix_if pix ();

  // ==========================================================================
  // Picture context
  // ==========================================================================
  always_comb begin
    pic.start            = pic_start;
    pic.active           = 1'b0;
    pic.quiesce          = quiesce;
    pic.params           = '0;
    pic.params.width_mbs = width_mbs;
    pic.params.pitch     = pitch;
    pic.scaling          = '0;
    pic.desc             = '0;
    pic.desc.cur_slot    = cur_slot;
    pic.dpb              = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (cur_slot == SLOT_W'(s)) begin
        pic.dpb[s].luma_base   = luma_base;
        pic.dpb[s].chroma_base = chroma_base;
      end
    end
  end

  assign wb_done = pic.wb_done;
  assign idle    = pic.idle;
  assign axi_err = pic.axi_err[ERR_AXI];

  // ==========================================================================
  // Client ports
  // ==========================================================================
  for (genvar c = 0; c < 4; c++) begin : g_rd
    assign rd[c].req_valid = rd_req_valid[c];
    assign rd[c].req_addr  = rd_req_addr[c];
    assign rd[c].req_len   = rd_req_len[c];
    assign rd[c].req_tag   = rd_req_tag[c];
    assign rd_req_ready[c] = rd[c].req_ready;
    assign rd_rsp_valid[c] = rd[c].rsp_valid;
    assign rd_rsp_data[c]  = rd[c].rsp_data;
    assign rd_rsp_last[c]  = rd[c].rsp_last;
    assign rd_rsp_err[c]   = rd[c].rsp_err;
    assign rd_rsp_tag[c]   = rd[c].rsp_tag;
  end

  for (genvar c = 0; c < 2; c++) begin : g_wr
    assign wr[c].req_valid = wr_req_valid[c];
    assign wr[c].req_addr  = wr_req_addr[c];
    assign wr[c].req_len   = wr_req_len[c];
    assign wr[c].req_tag   = wr_req_tag[c];
    assign wr[c].dat_valid = wr_dat_valid[c];
    assign wr[c].dat_data  = wr_dat_data[c];
    assign wr[c].dat_strb  = wr_dat_strb[c];
    assign wr[c].dat_last  = wr_dat_last[c];
    assign wr_req_ready[c] = wr[c].req_ready;
    assign wr_dat_ready[c] = wr[c].dat_ready;
    assign wr_rsp_valid[c] = wr[c].rsp_valid;
    assign wr_rsp_err[c]   = wr[c].rsp_err;
    assign wr_rsp_tag[c]   = wr[c].rsp_tag;
  end

  assign pix.valid = pix_valid;
  assign pix.plane = plane_e'(pix_plane);
  assign pix.mb_x  = pix_mb_x;
  assign pix.y     = pix_y;
  assign pix.data  = pix_data;
  assign pix.last  = pix_last;
  assign pix_ready = pix.ready;

  // ==========================================================================
  // Line stores, idle
  // ==========================================================================
  ids_spill_if spill[SPILL_STORES] ();

  for (genvar s = 0; s < SPILL_STORES; s++) begin : g_store
    assign spill[s].rec_beats = 5'd1;
    assign spill[s].pair_rows = 1'b0;
    assign spill[s].put_valid = 1'b0;
    assign spill[s].put_data  = '0;
    assign spill[s].put_recs  = '0;
    assign spill[s].slot_free = 1'b0;
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  ids_axi #(
      .SMALL(SMALL)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_rst_n   (core_rst_n),
      .pic          (pic.axi),
      .cmd_rd       (rd[0].server),
      .cmd_wr       (wr[0].server),
      .bsr_rd       (rd[1].server),
      .col_rd       (rd[2].server),
      .col_wr       (wr[1].server),
      .ref_rd       (rd[3].server),
      .wb           (pix.dst),
      .nbr_spill    (spill[0].engine),
      .nbctx_spill  (spill[1].engine),
      .ipr_spill    (spill[2].engine),
      .dbf_spill    (spill[3].engine),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arqos  (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
