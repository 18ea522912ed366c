// ============================================================================
// ids_dbf_store.sv : deblocking line store of rows above
// ============================================================================

// One word per MB or pair column: the last eight luma and four chroma rows
// in picture order, and the parameters of the bottom blocks of both
// macroblocks. A read of the column written in the same cycle takes the
// written word (one-column pictures). In the small build the words of
// pictures wider than the window travel through the row spill engine.
module ids_dbf_store
  import ids_pkg::*;
  import ids_dbf_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               pic_start,
    input  logic              [        MB_X_W:0]               width,
    input  logic                                               mbaff,
    input  logic                                               left_field,
    input  blk_t              [             1:0][NUM_BLKS-1:0] left_blk,
    input  edge_par_t         [             1:0]               left_bottom,
    input  logic                                               wr_en,
    input  logic              [        MB_X_W:0]               wr_addr,
    output logic                                               wr_ready,
    input  logic                                               rd_en,
    input  logic              [      MB_Y_W-1:0]               rd_row,
    input  logic              [        MB_X_W:0]               rd_addr,
    output logic                                               rd_ready,
    output logic                                               top_load,
    output logic              [128*TOP_BLKS-1:0]               top_data,
    output edge_par_t         [             1:0]               top_bottom,
           ids_spill_if.store                                  spill
);

  localparam int unsigned PAR_W = $bits(edge_par_t);
  localparam int unsigned LS_W = 2 * PAR_W + 128 * TOP_BLKS;

  logic [LS_W-1:0] wr_data;
  logic [LS_W-1:0] rd_data;
  logic            bypass;
  logic [LS_W-1:0] bypass_data;
  logic [LS_W-1:0] word;

  // ==========================================================================
  // Word of the left pair
  // ==========================================================================
  always_comb begin
    logic [4:0] y;
    logic       m;
    logic [3:0] r;
    wr_data = '0;
    for (int t = 0; t < 8; t++) begin
      y = 5'(24 + t);
      if (!mbaff) {m, r} = {1'b0, 4'(8 + t)};
      else if (left_field) {m, r} = {y[0], y[4:1]};
      else {m, r} = y;
      for (int c = 0; c < 4; c++) begin
        wr_data[128*(4*(t/4)+c)+32*(t%4)+:32] = left_blk[m][luma_blk(2'(c), r[3:2])][4*r[1:0]+:4];
      end
    end
    for (int t = 0; t < 4; t++) begin
      y = 5'(12 + t);
      if (!mbaff) {m, r} = {1'b0, 4'(4 + t)};
      else if (left_field) {m, r} = {y[0], 1'b0, y[3:1]};
      else {m, r} = {y[3], 1'b0, y[2:0]};
      for (int comp = 0; comp < 2; comp++) begin
        for (int c = 0; c < 2; c++) begin
          wr_data[128*(8+2*comp+c)+32*t+:32] = left_blk[m][16+4*comp+2*r[2]+c][4*r[1:0]+:4];
        end
      end
    end
    wr_data[LS_W-1-:2*PAR_W] = left_bottom;
  end

  // ==========================================================================
  // RAM and bypass
  // ==========================================================================
  always_ff @(posedge clk) begin
    top_load    <= rd_en;
    bypass      <= rd_en && wr_en && (wr_addr == rd_addr);
    bypass_data <= wr_data;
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

  assign word       = bypass ? bypass_data : rd_data;
  assign top_data   = word[128*TOP_BLKS-1:0];
  assign top_bottom = word[LS_W-1-:2*PAR_W];

endmodule
