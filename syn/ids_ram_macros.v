// ============================================================================
// ids_ram_macros.v : ASAP7 fakeram and fakeregfile declarations and models
// ============================================================================

// Synthesis sees empty blackboxes, whose timing and area come from the
// platform liberty files. Simulation and lint see the models below. The
// platform's own Verilog models do not match the fakeregfile liberty pins, and
// the fakeram ones OR the write data into the array, so they are not used.

// Both models hold their read data in a cycle without a read and return the
// old word when one address is read and written in the same cycle. A
// production memory replacing a macro must behave the same, because
// ids_ram_1r1w and ids_ram_1rw rely on it.

// One file holds the whole macro library, as its liberty and LEF do.
/* verilator lint_off DECLFILENAME */

`ifndef SYNTHESIS

// ----------------------------------------------------------------------------
// Models
// ----------------------------------------------------------------------------
module ids_ram_macro_1r1w_model #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

module ids_ram_macro_1rw_model #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule

`endif

// ----------------------------------------------------------------------------
// fakeregfile, one read and one write port
// ----------------------------------------------------------------------------
(* blackbox *)
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);
`ifndef SYNTHESIS
  ids_ram_macro_1r1w_model #(
      .WIDTH(46),
      .DEPTH(32)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
`endif
endmodule

(* blackbox *)
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
`ifndef SYNTHESIS
  ids_ram_macro_1r1w_model #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
`endif
endmodule

(* blackbox *)
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
`ifndef SYNTHESIS
  ids_ram_macro_1r1w_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
`endif
endmodule

// ----------------------------------------------------------------------------
// fakeram, one read or write port
// ----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output wire [33:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(34),
      .DEPTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram7_64x21 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [20:0] wd_in,
    output wire [20:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(21),
      .DEPTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram7_64x25 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [24:0] wd_in,
    output wire [24:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(25),
      .DEPTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram7_64x28 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [27:0] wd_in,
    output wire [27:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(28),
      .DEPTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram_256x128 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [127:0] wd_in,
    output wire [127:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(128),
      .DEPTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram_32x46 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 4:0] addr_in,
    input  wire [45:0] wd_in,
    output wire [45:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(46),
      .DEPTH(32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram_512x8 (
    input  wire       clk,
    input  wire       ce_in,
    input  wire       we_in,
    input  wire [8:0] addr_in,
    input  wire [7:0] wd_in,
    output wire [7:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(8),
      .DEPTH(512)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram_64x20 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [19:0] wd_in,
    output wire [19:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(20),
      .DEPTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule

(* blackbox *)
module fakeram_64x22 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [21:0] wd_in,
    output wire [21:0] rd_out
);
`ifndef SYNTHESIS
  ids_ram_macro_1rw_model #(
      .WIDTH(22),
      .DEPTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`endif
endmodule
