// ============================================================================
// ids_itq_idct8_rowbuf.sv : one 8x8 row pass result buffer
// ============================================================================

module ids_itq_idct8_rowbuf
  import ids_pkg::*;
  import ids_itq_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned UNITS = SMALL ? 1 : 2,
    localparam int unsigned STEPS = 8 / UNITS,
    localparam int unsigned CNT_W = $clog2(STEPS)
) (
    input logic clk,

    // Rows of one row pass step
    input logic [CNT_W-1:0]                  wr_step,
    input logic                              wr_en,
    input logic [UNITS-1:0][7:0][COEF_W-1:0] wr_rows,

    // Columns of one column pass step
    input  logic [CNT_W-1:0]                  rd_step,
    output logic [UNITS-1:0][7:0][COEF_W-1:0] rd_cols
);

  logic [63:0][COEF_W-1:0] coef_q;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      for (int u = 0; u < UNITS; u++) begin
        for (int c = 0; c < 8; c++) coef_q[(32'(wr_step)*UNITS+u)*8+c] <= wr_rows[u][c];
      end
    end
  end

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      for (int i = 0; i < 8; i++) rd_cols[u][i] = coef_q[i*8+32'(rd_step)*UNITS+u];
    end
  end

endmodule
