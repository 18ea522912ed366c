// ============================================================================
// ids_dbf_store.sv : deblocking line store of rows above
// ============================================================================

// One word per MB or pair column: the last eight luma and four chroma rows
// in picture order, and the parameters of the bottom blocks of both
// macroblocks. The rows are collected from the row reads of the left pass
// into the word register, which holds the word after it is written. In the
// small build the words of pictures wider than the window travel through the
// row spill engine.
module ids_dbf_store
  import ids_pkg::*;
  import ids_dbf_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 pic_start,
    input  logic              [        MB_X_W:0] width,
    input  logic                                 row_valid,
    input  logic                                 row_chroma,
    input  logic              [             2:0] row_n,
    input  slice_t            [             3:0] row_data,
    input  edge_par_t         [             1:0] left_bottom,
    input  logic                                 wr_en,
    input  logic              [        MB_X_W:0] wr_addr,
    output logic                                 wr_ready,
    input  logic                                 rd_en,
    input  logic              [      MB_Y_W-1:0] rd_row,
    input  logic              [        MB_X_W:0] rd_addr,
    output logic                                 rd_ready,
    output logic                                 top_load,
    output logic              [128*TOP_BLKS-1:0] top_data,
    output edge_par_t         [             1:0] top_bottom,
    output logic              [128*TOP_BLKS-1:0] word_rows,
           ids_spill_if.store                    spill
);

  localparam int unsigned PAR_W = $bits(edge_par_t);
  localparam int unsigned LS_W = 2 * PAR_W + 128 * TOP_BLKS;

  logic [LS_W-1:0] wr_data;
  logic [LS_W-1:0] rd_data;

  // ==========================================================================
  // Word of the left pair
  // ==========================================================================
  // Luma row t is block {t[2], column}, chroma row t block 8 + 2 x component
  // + column, each at row t[1:0]
  for (genvar t = 0; t < 8; t++) begin : g_luma_row
    for (genvar c = 0; c < 4; c++) begin : g_col
      always_ff @(posedge clk) begin
        if (row_valid && !row_chroma && row_n == 3'(t))
          word_rows[128*(4*(t/4)+c)+32*(t%4)+:32] <= row_data[c];
      end
    end
  end

  for (genvar t = 0; t < 4; t++) begin : g_chroma_row
    for (genvar c = 0; c < 4; c++) begin : g_col
      always_ff @(posedge clk) begin
        if (row_valid && row_chroma && row_n[1:0] == 2'(t))
          word_rows[128*(8+c)+32*t+:32] <= row_data[c];
      end
    end
  end

  assign wr_data = {left_bottom, word_rows};

  // ==========================================================================
  // RAM
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) top_load <= 1'b0;
    else top_load <= rd_en;
  end

  ids_line_store #(
      .WIDTH    (LS_W),
      .SMALL    (SMALL),
      .PAIR_ROWS(1'b1)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .pic_start(pic_start),
      .width    (width),
      .wr_en    (wr_en),
      .wr_col   (wr_addr),
      .wr_data  (wr_data),
      .wr_ready (wr_ready),
      .rd_en    (rd_en),
      .rd_row   (rd_row),
      .rd_col   (rd_addr),
      .rd_data  (rd_data),
      .rd_ready (rd_ready),
      .spill    (spill)
  );

  assign top_data   = rd_data[128*TOP_BLKS-1:0];
  assign top_bottom = rd_data[LS_W-1-:2*PAR_W];

endmodule
