// ============================================================================
// ids_itq_idct8_outbuf.sv : one 8x8 residual buffer, read as 4x4 blocks
// ============================================================================

module ids_itq_idct8_outbuf
  import ids_pkg::*;
  import ids_itq_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned UNITS = SMALL ? 1 : 2,
    localparam int unsigned STEPS = 8 / UNITS,
    localparam int unsigned CNT_W = $clog2(STEPS)
) (
    input logic clk,

    // Rounded columns of one column pass step
    input logic [CNT_W-1:0]                 wr_step,
    input logic                             wr_en,
    input logic [UNITS-1:0][7:0][OUT_W-1:0] wr_cols,

    // 4x4 block: top left, top right, bottom left, bottom right
    input  logic [ 1:0]            rd_blk,
    output logic [15:0][OUT_W-1:0] rd_res
);

  logic [63:0][OUT_W-1:0] res_q;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      for (int u = 0; u < UNITS; u++) begin
        for (int i = 0; i < 8; i++) res_q[i*8+32'(wr_step)*UNITS+u] <= wr_cols[u][i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        rd_res[i*4+j] = res_q[(4*32'(rd_blk[1])+i)*8+4*32'(rd_blk[0])+j];
      end
    end
  end

endmodule
