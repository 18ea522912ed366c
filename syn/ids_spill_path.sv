// ============================================================================
// ids_spill_path.sv : memory port and deblocking line store layout block
// ============================================================================

// The small build's slowest path runs from the read response of the memory
// port to the write enables of the deblocking line store macros, so the
// layout block holds both units. The picture context is split into one port
// per modport, because the block boundary needs a direction for every signal.
module ids_spill_path
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                core_rst_n,
           ids_pic_if.axi                       pic_axi,
           ids_pic_if.user                      pic_dbf,
           ids_rd_if.server                     cmd_rd,
           ids_wr_if.server                     cmd_wr,
           ids_rd_if.server                     bsr_rd,
           ids_rd_if.server                     col_rd,
           ids_wr_if.server                     col_wr,
           ids_rd_if.server                     ref_rd,
           ids_spill_if.engine                  nbr_spill,
           ids_spill_if.engine                  nbctx_spill,
           ids_spill_if.engine                  ipr_spill,
           ids_dbfinfo_if.dst                   info,
           ids_recon_if.dst                     recon,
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

  ids_pix_if wb_pix ();
  ids_spill_if dbf_spill ();

  ids_dbf #(
      .SMALL(SMALL)
  ) u_dbf (
      .clk  (clk),
      .rst_n(core_rst_n),
      .pic  (pic_dbf),
      .info (info),
      .recon(recon),
      .pix  (wb_pix.src),
      .spill(dbf_spill.store)
  );

  ids_axi #(
      .SMALL(SMALL)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .core_rst_n(core_rst_n),
      .pic(pic_axi),
      .cmd_rd(cmd_rd),
      .cmd_wr(cmd_wr),
      .bsr_rd(bsr_rd),
      .col_rd(col_rd),
      .col_wr(col_wr),
      .ref_rd(ref_rd),
      .wb(wb_pix.dst),
      .nbr_spill(nbr_spill),
      .nbctx_spill(nbctx_spill),
      .ipr_spill(ipr_spill),
      .dbf_spill(dbf_spill.engine),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

endmodule
