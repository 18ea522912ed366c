// ============================================================================
// ids_ram_1rw.sv : single-port RAM wrapper, registered read
// ============================================================================

// Behavioural model. Synthesis maps arrays over 4,096 bits onto the ASAP7
// fakeram macros through syn/ids_ram_map.v. No write mask, as the macros.
module ids_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (wr_en) mem[addr] <= wr_data;
      else rd_data <= mem[addr];
    end
  end

endmodule
