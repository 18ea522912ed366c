// ============================================================================
// ids_cavlc_pkg.sv : CAVLC code tables and element decoders
// ============================================================================

package ids_cavlc_pkg;

  import ids_pkg::*;

  // ==========================================================================
  // Code tables of ITU-T H.264 clause 9.2 (Tables 9-5, 9-7 to 9-10) and the
  // coded_block_pattern mapping of clause 9.1.2 (Table 9-4, ChromaArrayType 1)
  // ==========================================================================
  // coeff_token: table (nC 0..1, 2..3, 4..7, chroma DC), length, code, TotalCoeff, TrailingOnes
  localparam logic [199:0][29:0] COEFF_TOKEN = {
    {2'd3, 5'd7, 16'd0, 5'd4, 2'd3},
    {2'd3, 5'd8, 16'd2, 5'd4, 2'd2},
    {2'd3, 5'd8, 16'd3, 5'd4, 2'd1},
    {2'd3, 5'd6, 16'd2, 5'd4, 2'd0},
    {2'd3, 5'd6, 16'd5, 5'd3, 2'd3},
    {2'd3, 5'd7, 16'd2, 5'd3, 2'd2},
    {2'd3, 5'd7, 16'd3, 5'd3, 2'd1},
    {2'd3, 5'd6, 16'd3, 5'd3, 2'd0},
    {2'd3, 5'd3, 16'd1, 5'd2, 2'd2},
    {2'd3, 5'd6, 16'd6, 5'd2, 2'd1},
    {2'd3, 5'd6, 16'd4, 5'd2, 2'd0},
    {2'd3, 5'd1, 16'd1, 5'd1, 2'd1},
    {2'd3, 5'd6, 16'd7, 5'd1, 2'd0},
    {2'd3, 5'd2, 16'd1, 5'd0, 2'd0},
    {2'd2, 5'd10, 16'd2, 5'd16, 2'd3},
    {2'd2, 5'd10, 16'd3, 5'd16, 2'd2},
    {2'd2, 5'd10, 16'd4, 5'd16, 2'd1},
    {2'd2, 5'd10, 16'd1, 5'd16, 2'd0},
    {2'd2, 5'd10, 16'd6, 5'd15, 2'd3},
    {2'd2, 5'd10, 16'd7, 5'd15, 2'd2},
    {2'd2, 5'd10, 16'd8, 5'd15, 2'd1},
    {2'd2, 5'd10, 16'd5, 5'd15, 2'd0},
    {2'd2, 5'd10, 16'd10, 5'd14, 2'd3},
    {2'd2, 5'd10, 16'd11, 5'd14, 2'd2},
    {2'd2, 5'd10, 16'd12, 5'd14, 2'd1},
    {2'd2, 5'd10, 16'd9, 5'd14, 2'd0},
    {2'd2, 5'd9, 16'd12, 5'd13, 2'd3},
    {2'd2, 5'd9, 16'd9, 5'd13, 2'd2},
    {2'd2, 5'd9, 16'd7, 5'd13, 2'd1},
    {2'd2, 5'd10, 16'd13, 5'd13, 2'd0},
    {2'd2, 5'd8, 16'd8, 5'd12, 2'd3},
    {2'd2, 5'd9, 16'd13, 5'd12, 2'd2},
    {2'd2, 5'd9, 16'd10, 5'd12, 2'd1},
    {2'd2, 5'd9, 16'd8, 5'd12, 2'd0},
    {2'd2, 5'd8, 16'd12, 5'd11, 2'd3},
    {2'd2, 5'd8, 16'd9, 5'd11, 2'd2},
    {2'd2, 5'd9, 16'd14, 5'd11, 2'd1},
    {2'd2, 5'd9, 16'd11, 5'd11, 2'd0},
    {2'd2, 5'd7, 16'd12, 5'd10, 2'd3},
    {2'd2, 5'd8, 16'd13, 5'd10, 2'd2},
    {2'd2, 5'd8, 16'd10, 5'd10, 2'd1},
    {2'd2, 5'd9, 16'd15, 5'd10, 2'd0},
    {2'd2, 5'd6, 16'd12, 5'd9, 2'd3},
    {2'd2, 5'd7, 16'd10, 5'd9, 2'd2},
    {2'd2, 5'd8, 16'd14, 5'd9, 2'd1},
    {2'd2, 5'd8, 16'd11, 5'd9, 2'd0},
    {2'd2, 5'd5, 16'd13, 5'd8, 2'd3},
    {2'd2, 5'd7, 16'd13, 5'd8, 2'd2},
    {2'd2, 5'd7, 16'd14, 5'd8, 2'd1},
    {2'd2, 5'd8, 16'd15, 5'd8, 2'd0},
    {2'd2, 5'd4, 16'd8, 5'd7, 2'd3},
    {2'd2, 5'd6, 16'd9, 5'd7, 2'd2},
    {2'd2, 5'd6, 16'd10, 5'd7, 2'd1},
    {2'd2, 5'd7, 16'd8, 5'd7, 2'd0},
    {2'd2, 5'd4, 16'd9, 5'd6, 2'd3},
    {2'd2, 5'd6, 16'd13, 5'd6, 2'd2},
    {2'd2, 5'd6, 16'd14, 5'd6, 2'd1},
    {2'd2, 5'd7, 16'd9, 5'd6, 2'd0},
    {2'd2, 5'd4, 16'd10, 5'd5, 2'd3},
    {2'd2, 5'd5, 16'd9, 5'd5, 2'd2},
    {2'd2, 5'd5, 16'd8, 5'd5, 2'd1},
    {2'd2, 5'd7, 16'd11, 5'd5, 2'd0},
    {2'd2, 5'd4, 16'd11, 5'd4, 2'd3},
    {2'd2, 5'd5, 16'd11, 5'd4, 2'd2},
    {2'd2, 5'd5, 16'd10, 5'd4, 2'd1},
    {2'd2, 5'd7, 16'd15, 5'd4, 2'd0},
    {2'd2, 5'd4, 16'd12, 5'd3, 2'd3},
    {2'd2, 5'd5, 16'd14, 5'd3, 2'd2},
    {2'd2, 5'd5, 16'd12, 5'd3, 2'd1},
    {2'd2, 5'd6, 16'd8, 5'd3, 2'd0},
    {2'd2, 5'd4, 16'd13, 5'd2, 2'd2},
    {2'd2, 5'd5, 16'd15, 5'd2, 2'd1},
    {2'd2, 5'd6, 16'd11, 5'd2, 2'd0},
    {2'd2, 5'd4, 16'd14, 5'd1, 2'd1},
    {2'd2, 5'd6, 16'd15, 5'd1, 2'd0},
    {2'd2, 5'd4, 16'd15, 5'd0, 2'd0},
    {2'd1, 5'd14, 16'd4, 5'd16, 2'd3},
    {2'd1, 5'd14, 16'd5, 5'd16, 2'd2},
    {2'd1, 5'd14, 16'd6, 5'd16, 2'd1},
    {2'd1, 5'd14, 16'd7, 5'd16, 2'd0},
    {2'd1, 5'd13, 16'd1, 5'd15, 2'd3},
    {2'd1, 5'd14, 16'd10, 5'd15, 2'd2},
    {2'd1, 5'd14, 16'd8, 5'd15, 2'd1},
    {2'd1, 5'd14, 16'd9, 5'd15, 2'd0},
    {2'd1, 5'd13, 16'd8, 5'd14, 2'd3},
    {2'd1, 5'd13, 16'd6, 5'd14, 2'd2},
    {2'd1, 5'd14, 16'd11, 5'd14, 2'd1},
    {2'd1, 5'd13, 16'd7, 5'd14, 2'd0},
    {2'd1, 5'd13, 16'd12, 5'd13, 2'd3},
    {2'd1, 5'd13, 16'd9, 5'd13, 2'd2},
    {2'd1, 5'd13, 16'd10, 5'd13, 2'd1},
    {2'd1, 5'd13, 16'd11, 5'd13, 2'd0},
    {2'd1, 5'd12, 16'd12, 5'd12, 2'd3},
    {2'd1, 5'd13, 16'd13, 5'd12, 2'd2},
    {2'd1, 5'd13, 16'd14, 5'd12, 2'd1},
    {2'd1, 5'd13, 16'd15, 5'd12, 2'd0},
    {2'd1, 5'd11, 16'd8, 5'd11, 2'd3},
    {2'd1, 5'd12, 16'd9, 5'd11, 2'd2},
    {2'd1, 5'd12, 16'd10, 5'd11, 2'd1},
    {2'd1, 5'd12, 16'd8, 5'd11, 2'd0},
    {2'd1, 5'd11, 16'd12, 5'd10, 2'd3},
    {2'd1, 5'd12, 16'd13, 5'd10, 2'd2},
    {2'd1, 5'd12, 16'd14, 5'd10, 2'd1},
    {2'd1, 5'd12, 16'd11, 5'd10, 2'd0},
    {2'd1, 5'd9, 16'd4, 5'd9, 2'd3},
    {2'd1, 5'd11, 16'd9, 5'd9, 2'd2},
    {2'd1, 5'd11, 16'd10, 5'd9, 2'd1},
    {2'd1, 5'd12, 16'd15, 5'd9, 2'd0},
    {2'd1, 5'd7, 16'd4, 5'd8, 2'd3},
    {2'd1, 5'd11, 16'd13, 5'd8, 2'd2},
    {2'd1, 5'd11, 16'd14, 5'd8, 2'd1},
    {2'd1, 5'd11, 16'd11, 5'd8, 2'd0},
    {2'd1, 5'd6, 16'd4, 5'd7, 2'd3},
    {2'd1, 5'd9, 16'd5, 5'd7, 2'd2},
    {2'd1, 5'd9, 16'd6, 5'd7, 2'd1},
    {2'd1, 5'd11, 16'd15, 5'd7, 2'd0},
    {2'd1, 5'd6, 16'd8, 5'd6, 2'd3},
    {2'd1, 5'd8, 16'd5, 5'd6, 2'd2},
    {2'd1, 5'd8, 16'd6, 5'd6, 2'd1},
    {2'd1, 5'd9, 16'd7, 5'd6, 2'd0},
    {2'd1, 5'd5, 16'd6, 5'd5, 2'd3},
    {2'd1, 5'd7, 16'd5, 5'd5, 2'd2},
    {2'd1, 5'd7, 16'd6, 5'd5, 2'd1},
    {2'd1, 5'd8, 16'd4, 5'd5, 2'd0},
    {2'd1, 5'd4, 16'd4, 5'd4, 2'd3},
    {2'd1, 5'd6, 16'd5, 5'd4, 2'd2},
    {2'd1, 5'd6, 16'd6, 5'd4, 2'd1},
    {2'd1, 5'd8, 16'd7, 5'd4, 2'd0},
    {2'd1, 5'd4, 16'd5, 5'd3, 2'd3},
    {2'd1, 5'd6, 16'd9, 5'd3, 2'd2},
    {2'd1, 5'd6, 16'd10, 5'd3, 2'd1},
    {2'd1, 5'd7, 16'd7, 5'd3, 2'd0},
    {2'd1, 5'd3, 16'd3, 5'd2, 2'd2},
    {2'd1, 5'd5, 16'd7, 5'd2, 2'd1},
    {2'd1, 5'd6, 16'd7, 5'd2, 2'd0},
    {2'd1, 5'd2, 16'd2, 5'd1, 2'd1},
    {2'd1, 5'd6, 16'd11, 5'd1, 2'd0},
    {2'd1, 5'd2, 16'd3, 5'd0, 2'd0},
    {2'd0, 5'd16, 16'd8, 5'd16, 2'd3},
    {2'd0, 5'd16, 16'd5, 5'd16, 2'd2},
    {2'd0, 5'd16, 16'd6, 5'd16, 2'd1},
    {2'd0, 5'd16, 16'd4, 5'd16, 2'd0},
    {2'd0, 5'd16, 16'd12, 5'd15, 2'd3},
    {2'd0, 5'd16, 16'd9, 5'd15, 2'd2},
    {2'd0, 5'd16, 16'd10, 5'd15, 2'd1},
    {2'd0, 5'd16, 16'd7, 5'd15, 2'd0},
    {2'd0, 5'd15, 16'd8, 5'd14, 2'd3},
    {2'd0, 5'd16, 16'd13, 5'd14, 2'd2},
    {2'd0, 5'd16, 16'd14, 5'd14, 2'd1},
    {2'd0, 5'd16, 16'd11, 5'd14, 2'd0},
    {2'd0, 5'd15, 16'd12, 5'd13, 2'd3},
    {2'd0, 5'd15, 16'd9, 5'd13, 2'd2},
    {2'd0, 5'd15, 16'd1, 5'd13, 2'd1},
    {2'd0, 5'd16, 16'd15, 5'd13, 2'd0},
    {2'd0, 5'd14, 16'd8, 5'd12, 2'd3},
    {2'd0, 5'd15, 16'd13, 5'd12, 2'd2},
    {2'd0, 5'd15, 16'd10, 5'd12, 2'd1},
    {2'd0, 5'd15, 16'd11, 5'd12, 2'd0},
    {2'd0, 5'd14, 16'd12, 5'd11, 2'd3},
    {2'd0, 5'd14, 16'd9, 5'd11, 2'd2},
    {2'd0, 5'd15, 16'd14, 5'd11, 2'd1},
    {2'd0, 5'd15, 16'd15, 5'd11, 2'd0},
    {2'd0, 5'd13, 16'd12, 5'd10, 2'd3},
    {2'd0, 5'd14, 16'd13, 5'd10, 2'd2},
    {2'd0, 5'd14, 16'd10, 5'd10, 2'd1},
    {2'd0, 5'd14, 16'd11, 5'd10, 2'd0},
    {2'd0, 5'd11, 16'd4, 5'd9, 2'd3},
    {2'd0, 5'd13, 16'd9, 5'd9, 2'd2},
    {2'd0, 5'd14, 16'd14, 5'd9, 2'd1},
    {2'd0, 5'd14, 16'd15, 5'd9, 2'd0},
    {2'd0, 5'd10, 16'd4, 5'd8, 2'd3},
    {2'd0, 5'd13, 16'd13, 5'd8, 2'd2},
    {2'd0, 5'd13, 16'd10, 5'd8, 2'd1},
    {2'd0, 5'd13, 16'd8, 5'd8, 2'd0},
    {2'd0, 5'd9, 16'd4, 5'd7, 2'd3},
    {2'd0, 5'd11, 16'd5, 5'd7, 2'd2},
    {2'd0, 5'd13, 16'd14, 5'd7, 2'd1},
    {2'd0, 5'd13, 16'd11, 5'd7, 2'd0},
    {2'd0, 5'd8, 16'd4, 5'd6, 2'd3},
    {2'd0, 5'd10, 16'd5, 5'd6, 2'd2},
    {2'd0, 5'd11, 16'd6, 5'd6, 2'd1},
    {2'd0, 5'd13, 16'd15, 5'd6, 2'd0},
    {2'd0, 5'd7, 16'd4, 5'd5, 2'd3},
    {2'd0, 5'd9, 16'd5, 5'd5, 2'd2},
    {2'd0, 5'd10, 16'd6, 5'd5, 2'd1},
    {2'd0, 5'd11, 16'd7, 5'd5, 2'd0},
    {2'd0, 5'd6, 16'd3, 5'd4, 2'd3},
    {2'd0, 5'd8, 16'd5, 5'd4, 2'd2},
    {2'd0, 5'd9, 16'd6, 5'd4, 2'd1},
    {2'd0, 5'd10, 16'd7, 5'd4, 2'd0},
    {2'd0, 5'd5, 16'd3, 5'd3, 2'd3},
    {2'd0, 5'd7, 16'd5, 5'd3, 2'd2},
    {2'd0, 5'd8, 16'd6, 5'd3, 2'd1},
    {2'd0, 5'd9, 16'd7, 5'd3, 2'd0},
    {2'd0, 5'd3, 16'd1, 5'd2, 2'd2},
    {2'd0, 5'd6, 16'd4, 5'd2, 2'd1},
    {2'd0, 5'd8, 16'd7, 5'd2, 2'd0},
    {2'd0, 5'd2, 16'd1, 5'd1, 2'd1},
    {2'd0, 5'd6, 16'd5, 5'd1, 2'd0},
    {2'd0, 5'd1, 16'd1, 5'd0, 2'd0}
  };

  // total_zeros: tzVlcIndex (16 + index for chroma DC), length, code, total_zeros
  localparam logic [143:0][21:0] TOTAL_ZEROS = {
    {5'd19, 4'd1, 9'd0, 4'd1},
    {5'd19, 4'd1, 9'd1, 4'd0},
    {5'd18, 4'd2, 9'd0, 4'd2},
    {5'd18, 4'd2, 9'd1, 4'd1},
    {5'd18, 4'd1, 9'd1, 4'd0},
    {5'd17, 4'd3, 9'd0, 4'd3},
    {5'd17, 4'd3, 9'd1, 4'd2},
    {5'd17, 4'd2, 9'd1, 4'd1},
    {5'd17, 4'd1, 9'd1, 4'd0},
    {5'd15, 4'd1, 9'd1, 4'd1},
    {5'd15, 4'd1, 9'd0, 4'd0},
    {5'd14, 4'd1, 9'd1, 4'd2},
    {5'd14, 4'd2, 9'd1, 4'd1},
    {5'd14, 4'd2, 9'd0, 4'd0},
    {5'd13, 4'd2, 9'd1, 4'd3},
    {5'd13, 4'd1, 9'd1, 4'd2},
    {5'd13, 4'd3, 9'd1, 4'd1},
    {5'd13, 4'd3, 9'd0, 4'd0},
    {5'd12, 4'd3, 9'd1, 4'd4},
    {5'd12, 4'd1, 9'd1, 4'd3},
    {5'd12, 4'd2, 9'd1, 4'd2},
    {5'd12, 4'd4, 9'd1, 4'd1},
    {5'd12, 4'd4, 9'd0, 4'd0},
    {5'd11, 4'd3, 9'd3, 4'd5},
    {5'd11, 4'd1, 9'd1, 4'd4},
    {5'd11, 4'd3, 9'd2, 4'd3},
    {5'd11, 4'd3, 9'd1, 4'd2},
    {5'd11, 4'd4, 9'd1, 4'd1},
    {5'd11, 4'd4, 9'd0, 4'd0},
    {5'd10, 4'd4, 9'd1, 4'd6},
    {5'd10, 4'd2, 9'd1, 4'd5},
    {5'd10, 4'd2, 9'd2, 4'd4},
    {5'd10, 4'd2, 9'd3, 4'd3},
    {5'd10, 4'd3, 9'd1, 4'd2},
    {5'd10, 4'd5, 9'd0, 4'd1},
    {5'd10, 4'd5, 9'd1, 4'd0},
    {5'd9, 4'd5, 9'd1, 4'd7},
    {5'd9, 4'd2, 9'd1, 4'd6},
    {5'd9, 4'd3, 9'd1, 4'd5},
    {5'd9, 4'd2, 9'd2, 4'd4},
    {5'd9, 4'd2, 9'd3, 4'd3},
    {5'd9, 4'd4, 9'd1, 4'd2},
    {5'd9, 4'd6, 9'd0, 4'd1},
    {5'd9, 4'd6, 9'd1, 4'd0},
    {5'd8, 4'd6, 9'd0, 4'd8},
    {5'd8, 4'd3, 9'd1, 4'd7},
    {5'd8, 4'd3, 9'd2, 4'd6},
    {5'd8, 4'd2, 9'd2, 4'd5},
    {5'd8, 4'd2, 9'd3, 4'd4},
    {5'd8, 4'd3, 9'd3, 4'd3},
    {5'd8, 4'd5, 9'd1, 4'd2},
    {5'd8, 4'd4, 9'd1, 4'd1},
    {5'd8, 4'd6, 9'd1, 4'd0},
    {5'd7, 4'd6, 9'd0, 4'd9},
    {5'd7, 4'd3, 9'd1, 4'd8},
    {5'd7, 4'd4, 9'd1, 4'd7},
    {5'd7, 4'd3, 9'd2, 4'd6},
    {5'd7, 4'd2, 9'd3, 4'd5},
    {5'd7, 4'd3, 9'd3, 4'd4},
    {5'd7, 4'd3, 9'd4, 4'd3},
    {5'd7, 4'd3, 9'd5, 4'd2},
    {5'd7, 4'd5, 9'd1, 4'd1},
    {5'd7, 4'd6, 9'd1, 4'd0},
    {5'd6, 4'd6, 9'd0, 4'd10},
    {5'd6, 4'd3, 9'd1, 4'd9},
    {5'd6, 4'd4, 9'd1, 4'd8},
    {5'd6, 4'd3, 9'd2, 4'd7},
    {5'd6, 4'd3, 9'd3, 4'd6},
    {5'd6, 4'd3, 9'd4, 4'd5},
    {5'd6, 4'd3, 9'd5, 4'd4},
    {5'd6, 4'd3, 9'd6, 4'd3},
    {5'd6, 4'd3, 9'd7, 4'd2},
    {5'd6, 4'd5, 9'd1, 4'd1},
    {5'd6, 4'd6, 9'd1, 4'd0},
    {5'd5, 4'd5, 9'd0, 4'd11},
    {5'd5, 4'd4, 9'd1, 4'd10},
    {5'd5, 4'd5, 9'd1, 4'd9},
    {5'd5, 4'd4, 9'd2, 4'd8},
    {5'd5, 4'd3, 9'd3, 4'd7},
    {5'd5, 4'd3, 9'd4, 4'd6},
    {5'd5, 4'd3, 9'd5, 4'd5},
    {5'd5, 4'd3, 9'd6, 4'd4},
    {5'd5, 4'd3, 9'd7, 4'd3},
    {5'd5, 4'd4, 9'd3, 4'd2},
    {5'd5, 4'd4, 9'd4, 4'd1},
    {5'd5, 4'd4, 9'd5, 4'd0},
    {5'd4, 4'd5, 9'd0, 4'd12},
    {5'd4, 4'd5, 9'd1, 4'd11},
    {5'd4, 4'd5, 9'd2, 4'd10},
    {5'd4, 4'd4, 9'd2, 4'd9},
    {5'd4, 4'd3, 9'd3, 4'd8},
    {5'd4, 4'd4, 9'd3, 4'd7},
    {5'd4, 4'd3, 9'd4, 4'd6},
    {5'd4, 4'd3, 9'd5, 4'd5},
    {5'd4, 4'd3, 9'd6, 4'd4},
    {5'd4, 4'd4, 9'd4, 4'd3},
    {5'd4, 4'd4, 9'd5, 4'd2},
    {5'd4, 4'd3, 9'd7, 4'd1},
    {5'd4, 4'd5, 9'd3, 4'd0},
    {5'd3, 4'd6, 9'd0, 4'd13},
    {5'd3, 4'd5, 9'd1, 4'd12},
    {5'd3, 4'd6, 9'd1, 4'd11},
    {5'd3, 4'd5, 9'd2, 4'd10},
    {5'd3, 4'd5, 9'd3, 4'd9},
    {5'd3, 4'd4, 9'd2, 4'd8},
    {5'd3, 4'd3, 9'd3, 4'd7},
    {5'd3, 4'd3, 9'd4, 4'd6},
    {5'd3, 4'd4, 9'd3, 4'd5},
    {5'd3, 4'd4, 9'd4, 4'd4},
    {5'd3, 4'd3, 9'd5, 4'd3},
    {5'd3, 4'd3, 9'd6, 4'd2},
    {5'd3, 4'd3, 9'd7, 4'd1},
    {5'd3, 4'd4, 9'd5, 4'd0},
    {5'd2, 4'd6, 9'd0, 4'd14},
    {5'd2, 4'd6, 9'd1, 4'd13},
    {5'd2, 4'd6, 9'd2, 4'd12},
    {5'd2, 4'd6, 9'd3, 4'd11},
    {5'd2, 4'd5, 9'd2, 4'd10},
    {5'd2, 4'd5, 9'd3, 4'd9},
    {5'd2, 4'd4, 9'd2, 4'd8},
    {5'd2, 4'd4, 9'd3, 4'd7},
    {5'd2, 4'd4, 9'd4, 4'd6},
    {5'd2, 4'd4, 9'd5, 4'd5},
    {5'd2, 4'd3, 9'd3, 4'd4},
    {5'd2, 4'd3, 9'd4, 4'd3},
    {5'd2, 4'd3, 9'd5, 4'd2},
    {5'd2, 4'd3, 9'd6, 4'd1},
    {5'd2, 4'd3, 9'd7, 4'd0},
    {5'd1, 4'd9, 9'd1, 4'd15},
    {5'd1, 4'd9, 9'd2, 4'd14},
    {5'd1, 4'd9, 9'd3, 4'd13},
    {5'd1, 4'd8, 9'd2, 4'd12},
    {5'd1, 4'd8, 9'd3, 4'd11},
    {5'd1, 4'd7, 9'd2, 4'd10},
    {5'd1, 4'd7, 9'd3, 4'd9},
    {5'd1, 4'd6, 9'd2, 4'd8},
    {5'd1, 4'd6, 9'd3, 4'd7},
    {5'd1, 4'd5, 9'd2, 4'd6},
    {5'd1, 4'd5, 9'd3, 4'd5},
    {5'd1, 4'd4, 9'd2, 4'd4},
    {5'd1, 4'd4, 9'd3, 4'd3},
    {5'd1, 4'd3, 9'd2, 4'd2},
    {5'd1, 4'd3, 9'd3, 4'd1},
    {5'd1, 4'd1, 9'd1, 4'd0}
  };

  // run_before: zerosLeft (7 for more than 6), length, code, run_before
  localparam logic [41:0][21:0] RUN_BEFORE = {
    {3'd7, 4'd11, 11'd1, 4'd14},
    {3'd7, 4'd10, 11'd1, 4'd13},
    {3'd7, 4'd9, 11'd1, 4'd12},
    {3'd7, 4'd8, 11'd1, 4'd11},
    {3'd7, 4'd7, 11'd1, 4'd10},
    {3'd7, 4'd6, 11'd1, 4'd9},
    {3'd7, 4'd5, 11'd1, 4'd8},
    {3'd7, 4'd4, 11'd1, 4'd7},
    {3'd7, 4'd3, 11'd1, 4'd6},
    {3'd7, 4'd3, 11'd2, 4'd5},
    {3'd7, 4'd3, 11'd3, 4'd4},
    {3'd7, 4'd3, 11'd4, 4'd3},
    {3'd7, 4'd3, 11'd5, 4'd2},
    {3'd7, 4'd3, 11'd6, 4'd1},
    {3'd7, 4'd3, 11'd7, 4'd0},
    {3'd6, 4'd3, 11'd4, 4'd6},
    {3'd6, 4'd3, 11'd5, 4'd5},
    {3'd6, 4'd3, 11'd2, 4'd4},
    {3'd6, 4'd3, 11'd3, 4'd3},
    {3'd6, 4'd3, 11'd1, 4'd2},
    {3'd6, 4'd3, 11'd0, 4'd1},
    {3'd6, 4'd2, 11'd3, 4'd0},
    {3'd5, 4'd3, 11'd0, 4'd5},
    {3'd5, 4'd3, 11'd1, 4'd4},
    {3'd5, 4'd3, 11'd2, 4'd3},
    {3'd5, 4'd3, 11'd3, 4'd2},
    {3'd5, 4'd2, 11'd2, 4'd1},
    {3'd5, 4'd2, 11'd3, 4'd0},
    {3'd4, 4'd3, 11'd0, 4'd4},
    {3'd4, 4'd3, 11'd1, 4'd3},
    {3'd4, 4'd2, 11'd1, 4'd2},
    {3'd4, 4'd2, 11'd2, 4'd1},
    {3'd4, 4'd2, 11'd3, 4'd0},
    {3'd3, 4'd2, 11'd0, 4'd3},
    {3'd3, 4'd2, 11'd1, 4'd2},
    {3'd3, 4'd2, 11'd2, 4'd1},
    {3'd3, 4'd2, 11'd3, 4'd0},
    {3'd2, 4'd2, 11'd0, 4'd2},
    {3'd2, 4'd2, 11'd1, 4'd1},
    {3'd2, 4'd1, 11'd1, 4'd0},
    {3'd1, 4'd1, 11'd0, 4'd1},
    {3'd1, 4'd1, 11'd1, 4'd0}
  };

  localparam logic [47:0][5:0] CBP_INTRA = {
    6'd41,
    6'd38,
    6'd40,
    6'd36,
    6'd34,
    6'd33,
    6'd32,
    6'd25,
    6'd22,
    6'd9,
    6'd6,
    6'd24,
    6'd20,
    6'd18,
    6'd17,
    6'd8,
    6'd4,
    6'd2,
    6'd1,
    6'd44,
    6'd42,
    6'd37,
    6'd35,
    6'd28,
    6'd26,
    6'd21,
    6'd19,
    6'd12,
    6'd10,
    6'd5,
    6'd3,
    6'd16,
    6'd46,
    6'd45,
    6'd43,
    6'd39,
    6'd14,
    6'd13,
    6'd11,
    6'd7,
    6'd30,
    6'd29,
    6'd27,
    6'd23,
    6'd0,
    6'd15,
    6'd31,
    6'd47
  };

  localparam logic [47:0][5:0] CBP_INTER = {
    6'd41,
    6'd38,
    6'd25,
    6'd22,
    6'd30,
    6'd29,
    6'd27,
    6'd23,
    6'd28,
    6'd26,
    6'd21,
    6'd19,
    6'd24,
    6'd20,
    6'd18,
    6'd17,
    6'd46,
    6'd45,
    6'd43,
    6'd39,
    6'd40,
    6'd36,
    6'd34,
    6'd33,
    6'd44,
    6'd42,
    6'd37,
    6'd35,
    6'd31,
    6'd9,
    6'd6,
    6'd14,
    6'd13,
    6'd11,
    6'd7,
    6'd47,
    6'd15,
    6'd12,
    6'd10,
    6'd5,
    6'd3,
    6'd32,
    6'd8,
    6'd4,
    6'd2,
    6'd1,
    6'd16,
    6'd0
  };

  // ==========================================================================
  // Window decoders (bit 63 of the window is the next bit)
  // ==========================================================================
  localparam int unsigned LZ_W = 7;

  function automatic logic [LZ_W-1:0] lzc64(input logic [63:0] win);
    lzc64 = 7'd64;
    for (int i = 0; i < 64; i++) begin
      if (win[i]) lzc64 = LZ_W'(63 - i);
    end
  endfunction

  // ue(v) codeNum and length. Codes of more than 16 leading zeros exceed every
  // element's range and are reported as not valid.
  typedef struct packed {
    logic        valid;
    logic [6:0]  len;
    logic [16:0] value;
  } ue_t;

  function automatic ue_t ue_decode(input logic [63:0] win);
    logic [LZ_W-1:0] lz;
    lz = lzc64(win);
    ue_decode.valid = (lz <= LZ_W'(16));
    ue_decode.len = {lz[5:0], 1'b1};
    ue_decode.value = 17'(win >> (7'd63 - {lz[5:0], 1'b0})) - 17'd1;
    if (!ue_decode.valid) begin
      ue_decode.len   = (lz > LZ_W'(63)) ? 7'd127 : {lz[5:0], 1'b1};
      ue_decode.value = '0;
    end
  endfunction

  // se(v) from the ue(v) codeNum
  function automatic logic signed [17:0] se_map(input logic [16:0] k);
    se_map = k[0] ? 18'(({1'b0, k} + 18'd1) >> 1) : -18'({1'b0, k} >> 1);
  endfunction

  // ==========================================================================
  // Macroblock and sub-macroblock types (Tables 7-11, 7-13, 7-14, 7-17, 7-18)
  // ==========================================================================
  typedef struct packed {
    logic            valid;
    mb_class_e       mb_class;
    logic            i_nxn;
    logic            i16;
    logic            pcm;
    logic            direct16;    // B_Direct_16x16
    logic            is8x8;       // P_8x8, P_8x8ref0, B_8x8
    logic            ref0;        // P_8x8ref0
    part_e           part;
    logic [1:0][1:0] pred;        // pred_dir_e of partitions 0 and 1
    logic [1:0]      i16_mode;
    logic [1:0]      cbp_chroma;
    logic [3:0]      cbp_luma;
  } mbt_t;

  function automatic mbt_t intra_type(input logic [5:0] t);
    intra_type          = '0;
    intra_type.valid    = (t <= 6'd25);
    intra_type.mb_class = MBC_I_NXN;
    intra_type.part     = PART_16X16;
    if (t == 6'd0) begin
      intra_type.i_nxn = 1'b1;
    end else if (t == 6'd25) begin
      intra_type.pcm      = 1'b1;
      intra_type.mb_class = MBC_I_PCM;
    end else if (t < 6'd25) begin
      intra_type.i16 = 1'b1;
      intra_type.mb_class = MBC_I_16X16;
      intra_type.i16_mode = 2'(t - 6'd1);
      intra_type.cbp_luma = (t >= 6'd13) ? 4'hf : 4'h0;
      intra_type.cbp_chroma = (t >= 6'd21 || (t >= 6'd9 && t < 6'd13)) ? 2'd2 :
          (t >= 6'd17 || (t >= 6'd5 && t < 6'd9)) ? 2'd1 : 2'd0;
    end
  endfunction

  function automatic mbt_t p_type(input logic [5:0] t);
    if (t >= 6'd5) return intra_type(t - 6'd5);
    p_type          = '0;
    p_type.valid    = 1'b1;
    p_type.mb_class = MBC_INTER;
    p_type.pred     = {PRED_L0, PRED_L0};
    case (t[2:0])
      3'd0: p_type.part = PART_16X16;
      3'd1: p_type.part = PART_16X8;
      3'd2: p_type.part = PART_8X16;
      default: begin
        p_type.part  = PART_8X8;
        p_type.is8x8 = 1'b1;
        p_type.ref0  = (t == 6'd4);
      end
    endcase
  endfunction

  function automatic mbt_t b_type(input logic [5:0] t);
    logic [3:0] pair;
    if (t >= 6'd23) return intra_type(t - 6'd23);
    b_type          = '0;
    b_type.valid    = 1'b1;
    b_type.mb_class = MBC_INTER;
    if (t == 6'd0) begin
      b_type.direct16 = 1'b1;
      b_type.part     = PART_16X16;
      b_type.pred     = {PRED_DIRECT, PRED_DIRECT};
    end else if (t <= 6'd3) begin
      b_type.part = PART_16X16;
      b_type.pred = {2'(t - 6'd1), 2'(t - 6'd1)};
    end else if (t == 6'd22) begin
      b_type.part  = PART_8X8;
      b_type.is8x8 = 1'b1;
    end else begin
      b_type.part = t[0] ? PART_8X16 : PART_16X8;
      pair        = 4'((t - 6'd4) >> 1);
      case (pair)
        4'd0: b_type.pred = {PRED_L0, PRED_L0};
        4'd1: b_type.pred = {PRED_L1, PRED_L1};
        4'd2: b_type.pred = {PRED_L1, PRED_L0};
        4'd3: b_type.pred = {PRED_L0, PRED_L1};
        4'd4: b_type.pred = {PRED_BI, PRED_L0};
        4'd5: b_type.pred = {PRED_BI, PRED_L1};
        4'd6: b_type.pred = {PRED_L0, PRED_BI};
        4'd7: b_type.pred = {PRED_L1, PRED_BI};
        default: b_type.pred = {PRED_BI, PRED_BI};
      endcase
    end
  endfunction

  typedef struct packed {
    logic       valid;
    logic       direct;
    pred_dir_e  pred;
    sub_part_e  shape;
    logic [2:0] count;   // NumSubMbPart
  } sub_t;

  function automatic sub_t sub_type(input logic b_slice, input logic [16:0] t);
    sub_type = '0;
    if (!b_slice) begin
      sub_type.valid = (t <= 17'd3);
      sub_type.pred  = PRED_L0;
      sub_type.shape = sub_part_e'(t[1:0]);
    end else begin
      sub_type.valid = (t <= 17'd12);
      case (t[3:0])
        4'd0: begin
          sub_type.direct = 1'b1;
          sub_type.pred   = PRED_DIRECT;
          sub_type.shape  = SUB_8X8;
        end
        4'd1: {sub_type.pred, sub_type.shape} = {PRED_L0, SUB_8X8};
        4'd2: {sub_type.pred, sub_type.shape} = {PRED_L1, SUB_8X8};
        4'd3: {sub_type.pred, sub_type.shape} = {PRED_BI, SUB_8X8};
        4'd4: {sub_type.pred, sub_type.shape} = {PRED_L0, SUB_8X4};
        4'd5: {sub_type.pred, sub_type.shape} = {PRED_L0, SUB_4X8};
        4'd6: {sub_type.pred, sub_type.shape} = {PRED_L1, SUB_8X4};
        4'd7: {sub_type.pred, sub_type.shape} = {PRED_L1, SUB_4X8};
        4'd8: {sub_type.pred, sub_type.shape} = {PRED_BI, SUB_8X4};
        4'd9: {sub_type.pred, sub_type.shape} = {PRED_BI, SUB_4X8};
        4'd10: {sub_type.pred, sub_type.shape} = {PRED_L0, SUB_4X4};
        4'd11: {sub_type.pred, sub_type.shape} = {PRED_L1, SUB_4X4};
        default: {sub_type.pred, sub_type.shape} = {PRED_BI, SUB_4X4};
      endcase
    end
    case (sub_type.shape)
      SUB_8X8: sub_type.count = 3'd1;
      SUB_4X4: sub_type.count = 3'd4;
      default: sub_type.count = 3'd2;
    endcase
  endfunction

  function automatic logic uses_list(input logic [1:0] pred, input logic list);
    return (pred == PRED_BI) || (pred == (list ? PRED_L1 : PRED_L0));
  endfunction

  // 4x4 blocks of sub-partition s of quadrant q
  function automatic logic [15:0] sub_blocks(input logic [1:0] q, input sub_part_e shape,
                                             input logic [1:0] s);
    logic [3:0] quad;
    case (shape)
      SUB_8X8: quad = 4'b1111;
      SUB_8X4: quad = s[0] ? 4'b1100 : 4'b0011;
      SUB_4X8: quad = s[0] ? 4'b1010 : 4'b0101;
      default: quad = 4'b0001 << s;
    endcase
    return 16'(quad) << {q, 2'b00};
  endfunction

  // 8x8 quadrants of macroblock partition p
  function automatic logic [3:0] part_quads(input part_e part, input logic [1:0] p);
    case (part)
      PART_16X16: return 4'b1111;
      PART_16X8:  return p[0] ? 4'b1100 : 4'b0011;
      PART_8X16:  return p[0] ? 4'b1010 : 4'b0101;
      default:    return 4'b0001 << p;
    endcase
  endfunction

  function automatic logic [15:0] quad_blocks(input logic [3:0] quads);
    return {{4{quads[3]}}, {4{quads[2]}}, {4{quads[1]}}, {4{quads[0]}}};
  endfunction

  // ==========================================================================
  // Present ref_idx and mvd elements of partitions and sub-partitions
  // ==========================================================================
  // multi: per list, more than one reference index can be coded
  function automatic logic [7:0] ref_present(input logic is8x8, input logic ref0, input part_e part,
                                             input logic [1:0][1:0] pred, input sub_t [3:0] subs,
                                             input logic [1:0] multi);
    ref_present = '0;
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 4; p++) begin
        if (is8x8) begin
          ref_present[4*l+p] = multi[l] && !ref0 && !subs[p].direct &&
              uses_list(subs[p].pred, l[0]);
        end else if (p < ((part == PART_16X16) ? 1 : 2)) begin
          ref_present[4*l+p] = multi[l] && uses_list(pred[p], l[0]);
        end
      end
    end
  endfunction

  function automatic logic [31:0] mvd_present(input logic is8x8, input part_e part,
                                              input logic [1:0][1:0] pred, input sub_t [3:0] subs);
    mvd_present = '0;
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 4; p++) begin
        for (int s = 0; s < 4; s++) begin
          if (is8x8) begin
            mvd_present[16*l+4*p+s] = !subs[p].direct && uses_list(subs[p].pred, l[0]) &&
                (s < int'(subs[p].count));
          end else if (p < ((part == PART_16X16) ? 1 : 2) && s == 0) begin
            mvd_present[16*l+4*p+s] = uses_list(pred[p], l[0]);
          end
        end
      end
    end
  endfunction


  // ==========================================================================
  // Residual block steps and the neighbour context CAVLC reads
  // ==========================================================================
  typedef enum logic [1:0] {
    B_LUMA_DC,
    B_LUMA,
    B_CHROMA_DC,
    B_CHROMA_AC
  } blk_phase_e;

  // Edge coefficient counts, the part of the neighbour context nC needs
  typedef struct packed {
    logic [3:0]           a_avail;
    logic [3:0][4:0]      a_luma;
    logic [1:0][1:0]      a_chroma_avail;
    logic [1:0][1:0][4:0] a_chroma;
    logic [3:0]           b_avail;
    logic [3:0][4:0]      b_luma;
    logic [1:0][1:0]      b_chroma_avail;
    logic [1:0][1:0][4:0] b_chroma;
  } nb_counts_t;

  // The parts of the neighbour context that CAVLC uses
  typedef struct packed {
    logic       pair_a_avail;
    logic       pair_a_field;
    logic       pair_b_avail;
    logic       pair_b_field;
    nb_counts_t counts;
  } nb_use_t;

endpackage
