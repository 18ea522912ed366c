// ============================================================================
// ids_axi.sv : AXI4 manager, arbitration, write-back and row spill
// ============================================================================

module ids_axi
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                core_rst_n,
           ids_pic_if.axi                       pic,
           ids_rd_if.server                     cmd_rd,
           ids_wr_if.server                     cmd_wr,
           ids_rd_if.server                     bsr_rd,
           ids_rd_if.server                     col_rd,
           ids_wr_if.server                     col_wr,
           ids_rd_if.server                     ref_rd,
           ids_pix_if.dst                       wb,
           ids_spill_if.engine                  nbr_spill,
           ids_spill_if.engine                  nbctx_spill,
           ids_spill_if.engine                  ipr_spill,
           ids_spill_if.engine                  dbf_spill,
    output logic               [  AXI_ID_W-1:0] m_axi_awid,
    output logic               [    ADDR_W-1:0] m_axi_awaddr,
    output logic               [           7:0] m_axi_awlen,
    output logic               [           2:0] m_axi_awsize,
    output logic               [           1:0] m_axi_awburst,
    output logic                                m_axi_awlock,
    output logic               [           3:0] m_axi_awcache,
    output logic               [           2:0] m_axi_awprot,
    output logic               [           3:0] m_axi_awqos,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic               [AXI_DATA_W-1:0] m_axi_wdata,
    output logic               [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    input  logic               [  AXI_ID_W-1:0] m_axi_bid,
    input  logic               [           1:0] m_axi_bresp,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    output logic               [  AXI_ID_W-1:0] m_axi_arid,
    output logic               [    ADDR_W-1:0] m_axi_araddr,
    output logic               [           7:0] m_axi_arlen,
    output logic               [           2:0] m_axi_arsize,
    output logic               [           1:0] m_axi_arburst,
    output logic                                m_axi_arlock,
    output logic               [           3:0] m_axi_arcache,
    output logic               [           2:0] m_axi_arprot,
    output logic               [           3:0] m_axi_arqos,
    output logic                                m_axi_arvalid,
    input  logic                                m_axi_arready,
    input  logic               [  AXI_ID_W-1:0] m_axi_rid,
    input  logic               [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic               [           1:0] m_axi_rresp,
    input  logic                                m_axi_rlast,
    input  logic                                m_axi_rvalid,
    output logic                                m_axi_rready
);

  // Client-side state also clears in the first cycle of a hardware reset,
  // before the core reset from ids_cmd follows.
  logic client_rst_n;
  assign client_rst_n = rst_n && core_rst_n;

  // ==========================================================================
  // Fixed transaction attributes
  // ==========================================================================
  localparam logic [2:0] AXSIZE_16 = 3'd4;
  localparam logic [1:0] AXBURST_INCR = 2'd1;
  localparam logic [3:0] AXCACHE_NORMAL = 4'b0011;

  assign m_axi_awsize  = AXSIZE_16;
  assign m_axi_awburst = AXBURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXCACHE_NORMAL;
  assign m_axi_awprot  = '0;
  assign m_axi_awqos   = '0;
  assign m_axi_arsize  = AXSIZE_16;
  assign m_axi_arburst = AXBURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXCACHE_NORMAL;
  assign m_axi_arprot  = '0;
  assign m_axi_arqos   = '0;

  // ==========================================================================
  // Row spill
  // ==========================================================================
  ids_rd_if spl_rd ();
  ids_wr_if spl_wr ();
  logic spill_idle;

  ids_axi_spill #(
      .SMALL(SMALL)
  ) u_spill (
      .clk        (clk),
      .rst_n      (client_rst_n),
      .pic_start  (pic.start),
      .params     (pic.params),
      .nbr_spill  (nbr_spill),
      .nbctx_spill(nbctx_spill),
      .ipr_spill  (ipr_spill),
      .dbf_spill  (dbf_spill),
      .rd         (spl_rd.client),
      .wr         (spl_wr.client),
      .idle       (spill_idle)
  );

  // ==========================================================================
  // Reads
  // ==========================================================================
  logic rd_idle;
  logic rd_err;

  ids_axi_rd #(
      .SMALL(SMALL)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_rst_n   (client_rst_n),
      .quiesce      (pic.quiesce),
      .idle         (rd_idle),
      .err_event    (rd_err),
      .cmd_rd       (cmd_rd),
      .bsr_rd       (bsr_rd),
      .col_rd       (col_rd),
      .ref_rd       (ref_rd),
      .spl_rd       (spl_rd.server),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ==========================================================================
  // Frame write-back
  // ==========================================================================
  ids_wr_if wb_wr ();
  logic wb_done;

  ids_axi_wb u_wb (
      .clk      (clk),
      .rst_n    (client_rst_n),
      .pic_start(pic.start),
      .params   (pic.params),
      .desc     (pic.desc),
      .dpb      (pic.dpb),
      .pix      (wb),
      .wr       (wb_wr.client),
      .wb_done  (wb_done)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================
  logic wr_idle;
  logic wr_err;

  ids_axi_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_rst_n   (client_rst_n),
      .quiesce      (pic.quiesce),
      .idle         (wr_idle),
      .err_event    (wr_err),
      .cmd_wr       (cmd_wr),
      .col_wr       (col_wr),
      .wb_wr        (wb_wr.server),
      .spl_wr       (spl_wr.server),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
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
      .m_axi_bready (m_axi_bready)
  );

  // ==========================================================================
  // Picture reporting
  // ==========================================================================
  // A read and a write error event in one cycle would merge into one pulse,
  // so the write event waits for a cycle without a read event.
  localparam int unsigned ERR_WAIT_W = 4;

  logic [ERR_WAIT_W-1:0] wr_err_wait;
  logic                  wr_err_out;

  assign wr_err_out = !rd_err && (wr_err || (wr_err_wait != '0));

  always_ff @(posedge clk) begin
    if (!client_rst_n) begin
      wr_err_wait <= '0;
    end else if (wr_err && !wr_err_out) begin
      if (wr_err_wait != '1) wr_err_wait <= wr_err_wait + 1'b1;
    end else if (!wr_err && wr_err_out) begin
      wr_err_wait <= wr_err_wait - 1'b1;
    end
  end

  always_comb begin
    pic.axi_err          = '0;
    pic.axi_err[ERR_AXI] = rd_err || wr_err_out;
  end

  // Spill writes of the picture end before its status record, so a
  // write-back completion pulse waits for the spill engine.
  logic wb_pending;

  always_ff @(posedge clk) begin
    if (!client_rst_n || pic.start) wb_pending <= 1'b0;
    else if (spill_idle) wb_pending <= 1'b0;
    else if (wb_done) wb_pending <= 1'b1;
  end

  assign pic.wb_done = (wb_done || wb_pending) && spill_idle;
  assign pic.idle    = rd_idle && wr_idle;

endmodule
