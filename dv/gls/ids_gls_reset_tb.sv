// ============================================================================
// ids_gls_reset_tb.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ns / 10ps

module ids_gls_reset_tb;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 64;
  localparam int Controls = 8;
  localparam realtime HalfPeriod = 1.5;

  // Ports
  logic         clk;
  logic         rst_n;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  wire  [ 31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire  [  5:0] m_axi_awid;
  wire  [ 39:0] m_axi_awaddr;
  wire  [  7:0] m_axi_awlen;
  wire  [  2:0] m_axi_awsize;
  wire  [  1:0] m_axi_awburst;
  wire          m_axi_awlock;
  wire  [  3:0] m_axi_awcache;
  wire  [  2:0] m_axi_awprot;
  wire  [  3:0] m_axi_awqos;
  wire          m_axi_awvalid;
  logic         m_axi_awready;
  wire  [127:0] m_axi_wdata;
  wire  [ 15:0] m_axi_wstrb;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  logic         m_axi_wready;
  logic [  5:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  wire          m_axi_bready;
  wire  [  5:0] m_axi_arid;
  wire  [ 39:0] m_axi_araddr;
  wire  [  7:0] m_axi_arlen;
  wire  [  2:0] m_axi_arsize;
  wire  [  1:0] m_axi_arburst;
  wire          m_axi_arlock;
  wire  [  3:0] m_axi_arcache;
  wire  [  2:0] m_axi_arprot;
  wire  [  3:0] m_axi_arqos;
  wire          m_axi_arvalid;
  logic         m_axi_arready;
  logic [  5:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  wire          m_axi_rready;
  wire          irq;

  ids_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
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
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq          (irq)
  );

  // Control outputs
  wire [Controls-1:0] control = {
    pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, irq
  };

  // Values in reset, section 3.1 of the interface specification
  localparam logic [Controls-1:0] InReset = '0;

  function automatic string control_name(int index);
    case (index)
      7: return "pready";
      6: return "pslverr";
      5: return "m_axi_awvalid";
      4: return "m_axi_wvalid";
      3: return "m_axi_bready";
      2: return "m_axi_arvalid";
      1: return "m_axi_rready";
      default: return "irq";
    endcase
  endfunction

  // Clock
  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  int errors = 0;

  // Outputs are sampled on the falling edge, half a cycle after the rising edge
  // that changed them.
  task automatic check(input string phase, input int cycle, input bit in_reset);
    for (int index = 0; index < Controls; index++) begin
      string name = control_name(index);

      if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
        $display("ERROR: %s cycle %0d: %s is %b", phase, cycle, name, control[index]);
        errors++;
      end else if (in_reset && control[index] !== InReset[index]) begin
        $display("ERROR: %s cycle %0d: %s is %b, reset value %b", phase, cycle, name,
                 control[index], InReset[index]);
        errors++;
      end
    end
  endtask

  // Stimulus and checks
  initial begin
    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_bvalid  = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rid     = '0;
    m_axi_rdata   = '0;
    m_axi_rresp   = '0;
    m_axi_rlast   = 1'b0;
    m_axi_rvalid  = 1'b0;

    // Reset, checked from its second cycle
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      $display("reset cycle %0d: controls %b", cycle, control);
      if (cycle > 0) check("reset", cycle, 1'b1);
    end

    // Release on a falling edge, sampled by the next rising edge
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if (cycle < 4) $display("run cycle %0d: controls %b", cycle, control);
      check("run", cycle, 1'b0);
    end

    if (errors != 0) begin
      $display("FAIL gls-reset: %0d control output samples unknown or wrong", errors);
      $fatal(1, "gls-reset failed");
    end
    $display("PASS gls-reset: %0d control outputs known in %0d reset and %0d run cycles", Controls,
             ResetCycles - 1, CheckCycles);
    $finish;
  end

endmodule
