// ============================================================================
// ids_itq_idct8_coll.sv : one 8x8 collect buffer and raster read
// ============================================================================

module ids_itq_idct8_coll
  import ids_pkg::*;
  import ids_itq_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned UNITS = SMALL ? 1 : 2,
    localparam int unsigned STEPS = 8 / UNITS,
    localparam int unsigned CNT_W = $clog2(STEPS)
) (
    input logic clk,

    // Scaled chunk or I_PCM row
    input logic                    wr_en,
    input logic                    in_pcm,
    input logic                    in_chroma,
    input logic [ 2:0]             in_row,
    input logic                    in_half,
    input logic                    in_last,
    input logic                    in_field,
    input logic [15:0][COEF_W-1:0] in_coef,

    // Raster rows of one row pass step
    input  logic [CNT_W-1:0]                  rd_step,
    output logic [UNITS-1:0][7:0][COEF_W-1:0] rd_rows,
    output logic                              pcm
);

  typedef logic signed [COEF_W-1:0] coef_t;

  coef_t [63:0] coef_q;
  logic         field_q;
  logic         pcm_q;

  // ==========================================================================
  // Write, scan order or raster for I_PCM
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (wr_en) begin
      if (!in_pcm) begin
        for (int l = 0; l < 16; l++) coef_q[{l[3:0], in_row[1:0]}] <= in_coef[l];
      end else if (in_chroma) begin
        for (int c = 0; c < 8; c++) begin
          coef_q[{in_row[1:0], 1'b0, c[2:0]}] <= in_coef[c];
          coef_q[{in_row[1:0], 1'b1, c[2:0]}] <= in_coef[8+c];
        end
      end else begin
        for (int c = 0; c < 8; c++) begin
          coef_q[{in_row, c[2:0]}] <= in_coef[{in_half, c[2:0]}];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en && in_last) begin
      field_q <= in_field;
      pcm_q   <= in_pcm;
    end
  end

  assign pcm = pcm_q;

  // ==========================================================================
  // Read in raster order
  // ==========================================================================
  coef_t [63:0] raster;

  always_comb begin
    for (int p = 0; p < 64; p++) begin
      if (pcm_q) raster[p] = coef_q[p];
      else if (field_q) raster[p] = coef_q[unscan8(1'b1, 6'(p))];
      else raster[p] = coef_q[unscan8(1'b0, 6'(p))];
    end
    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < 8; c++) rd_rows[u][c] = raster[(32'(rd_step)*UNITS+u)*8+c];
    end
  end

endmodule
