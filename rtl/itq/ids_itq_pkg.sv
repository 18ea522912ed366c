// ============================================================================
// ids_itq_pkg.sv : inverse transform job record and constant tables
// ============================================================================

package ids_itq_pkg;

  import ids_pkg::*;

  // ==========================================================================
  // Jobs (one residual buffer chunk each)
  // ==========================================================================
  typedef enum logic [2:0] {
    JOB_LUMA4     = 3'd0,
    JOB_LUMA8     = 3'd1,
    JOB_LUMA_DC   = 3'd2,
    JOB_CHROMA_DC = 3'd3,
    JOB_CHROMA_AC = 3'd4,
    JOB_PCM       = 3'd5
  } job_kind_e;

  // blk is the luma block (JOB_LUMA4), the chroma block (JOB_CHROMA_AC) or the
  // 8x8 quadrant (JOB_LUMA8 and JOB_PCM, 4 and 5 for Cb and Cr samples). row
  // is the chunk within the quadrant (JOB_LUMA8) or the sample row (JOB_PCM).
  typedef struct packed {
    job_kind_e  kind;
    logic [3:0] blk;
    logic       cr;
    logic [2:0] row;
    logic       half;
    logic       last;
    logic       coded;
    logic       field;
    logic       intra;
    logic       i16;
    logic [5:0] qp;
  } job_t;

  // Chunk of an 8x8 quadrant or of I_PCM samples, after scaling
  typedef struct packed {
    logic       pcm;
    logic       chroma;
    logic [2:0] row;
    logic       half;
    logic       last;
    logic       field;
  } coll_job_t;

  localparam int unsigned COEF_W = 16;
  localparam int unsigned LS_W = 14;  // weightScale * normAdjust, at most 255 * 58
  localparam int unsigned PROD_W = COEF_W + LS_W + 1;
  localparam int unsigned OUT_W = 11;  // (x + 32) >> 6 of a 16-bit value, or a sample
  localparam int unsigned SHIFT_W = 3;

  // ==========================================================================
  // Scans, scan index to raster index y * N + x, and back
  // ==========================================================================
  // verilog_format: off
  localparam logic [63:0][5:0] ZIGZAG8 = {
    6'd63, 6'd62, 6'd55, 6'd47, 6'd54, 6'd61, 6'd60, 6'd53,
    6'd46, 6'd39, 6'd31, 6'd38, 6'd45, 6'd52, 6'd59, 6'd58,
    6'd51, 6'd44, 6'd37, 6'd30, 6'd23, 6'd15, 6'd22, 6'd29,
    6'd36, 6'd43, 6'd50, 6'd57, 6'd56, 6'd49, 6'd42, 6'd35,
    6'd28, 6'd21, 6'd14,  6'd7,  6'd6, 6'd13, 6'd20, 6'd27,
    6'd34, 6'd41, 6'd48, 6'd40, 6'd33, 6'd26, 6'd19, 6'd12,
     6'd5,  6'd4, 6'd11, 6'd18, 6'd25, 6'd32, 6'd24, 6'd17,
    6'd10,  6'd3,  6'd2,  6'd9, 6'd16,  6'd8,  6'd1,  6'd0
  };

  localparam logic [63:0][5:0] FIELD8 = {
    6'd63, 6'd55, 6'd47, 6'd39, 6'd31, 6'd23, 6'd62, 6'd54,
    6'd46, 6'd38, 6'd15,  6'd7, 6'd30, 6'd61, 6'd53, 6'd45,
    6'd37, 6'd22, 6'd14, 6'd29, 6'd60, 6'd52, 6'd44, 6'd36,
    6'd21,  6'd6, 6'd13, 6'd28, 6'd59, 6'd51, 6'd43, 6'd35,
    6'd20,  6'd5, 6'd12, 6'd27, 6'd58, 6'd50, 6'd42, 6'd34,
    6'd19,  6'd4, 6'd11, 6'd26, 6'd57, 6'd49, 6'd41, 6'd18,
     6'd3, 6'd10, 6'd33, 6'd56, 6'd48, 6'd40, 6'd25,  6'd2,
    6'd17, 6'd32, 6'd24,  6'd9,  6'd1, 6'd16,  6'd8,  6'd0
  };

  localparam logic [15:0][3:0] UNZIGZAG4 = {
    4'd15, 4'd14, 4'd10,  4'd9, 4'd13, 4'd11,  4'd8,  4'd3,
    4'd12,  4'd7,  4'd4,  4'd2,  4'd6,  4'd5,  4'd1,  4'd0
  };

  localparam logic [15:0][3:0] UNFIELD4 = {
    4'd15, 4'd11,  4'd7,  4'd4, 4'd14, 4'd10,  4'd6,  4'd3,
    4'd13,  4'd9,  4'd5,  4'd1, 4'd12,  4'd8,  4'd2,  4'd0
  };

  localparam logic [63:0][5:0] UNZIGZAG8 = {
    6'd63, 6'd62, 6'd58, 6'd57, 6'd49, 6'd48, 6'd36, 6'd35,
    6'd61, 6'd59, 6'd56, 6'd50, 6'd47, 6'd37, 6'd34, 6'd21,
    6'd60, 6'd55, 6'd51, 6'd46, 6'd38, 6'd33, 6'd22, 6'd20,
    6'd54, 6'd52, 6'd45, 6'd39, 6'd32, 6'd23, 6'd19, 6'd10,
    6'd53, 6'd44, 6'd40, 6'd31, 6'd24, 6'd18, 6'd11,  6'd9,
    6'd43, 6'd41, 6'd30, 6'd25, 6'd17, 6'd12,  6'd8,  6'd3,
    6'd42, 6'd29, 6'd26, 6'd16, 6'd13,  6'd7,  6'd4,  6'd2,
    6'd28, 6'd27, 6'd15, 6'd14,  6'd6,  6'd5,  6'd1,  6'd0
  };

  localparam logic [63:0][5:0] UNFIELD8 = {
    6'd63, 6'd57, 6'd50, 6'd43, 6'd35, 6'd27, 6'd19, 6'd12,
    6'd62, 6'd56, 6'd49, 6'd42, 6'd34, 6'd26, 6'd18, 6'd11,
    6'd61, 6'd55, 6'd48, 6'd41, 6'd33, 6'd25, 6'd17, 6'd10,
    6'd60, 6'd54, 6'd47, 6'd40, 6'd32, 6'd24, 6'd13,  6'd6,
    6'd59, 6'd51, 6'd44, 6'd36, 6'd28, 6'd20,  6'd9,  6'd5,
    6'd58, 6'd46, 6'd39, 6'd31, 6'd23, 6'd16,  6'd7,  6'd2,
    6'd53, 6'd45, 6'd37, 6'd29, 6'd21, 6'd14,  6'd4,  6'd1,
    6'd52, 6'd38, 6'd30, 6'd22, 6'd15,  6'd8,  6'd3,  6'd0
  };
  // verilog_format: on

  function automatic logic [3:0] unscan4(input logic field, input logic [3:0] pos);
    return field ? UNFIELD4[pos] : UNZIGZAG4[pos];
  endfunction

  function automatic logic [5:0] unscan8(input logic field, input logic [5:0] pos);
    return field ? UNFIELD8[pos] : UNZIGZAG8[pos];
  endfunction

  // Luma 4x4 block index to raster index of the block (y * 4 + x)
  function automatic logic [3:0] blk_raster(input logic [3:0] blk);
    return {blk[3], blk[1], blk[2], blk[0]};
  endfunction

  // ==========================================================================
  // Quantizer step tables
  // ==========================================================================
  function automatic logic [3:0] qp_div6(input logic [5:0] qp);
    qp_div6 = '0;
    for (int unsigned q = 6; q < 64; q += 6) begin
      if (qp >= 6'(q)) qp_div6 = 4'(q / 6);
    end
  endfunction

  function automatic logic [2:0] qp_mod6(input logic [5:0] qp);
    qp_mod6 = 3'(qp - 6'({qp_div6(qp), 2'b00} + {qp_div6(qp), 1'b0}));
  endfunction

  // normAdjust4x4(m, i, j) from the parity of row i and column j
  function automatic logic [4:0] norm4(input logic [2:0] m, input logic odd_i, input logic odd_j);
    logic [2:0][4:0] row;
    case (m)
      3'd0: row = {5'd13, 5'd16, 5'd10};
      3'd1: row = {5'd14, 5'd18, 5'd11};
      3'd2: row = {5'd16, 5'd20, 5'd13};
      3'd3: row = {5'd18, 5'd23, 5'd14};
      3'd4: row = {5'd20, 5'd25, 5'd16};
      default: row = {5'd23, 5'd29, 5'd18};
    endcase
    if (!odd_i && !odd_j) norm4 = row[0];
    else if (odd_i && odd_j) norm4 = row[1];
    else norm4 = row[2];
  endfunction

  // normAdjust8x8(m, i, j) from i % 4 and j % 4
  function automatic logic [5:0] norm8(input logic [2:0] m, input logic [1:0] i,
                                       input logic [1:0] j);
    logic [5:0][5:0] row;
    case (m)
      3'd0: row = {6'd24, 6'd25, 6'd19, 6'd32, 6'd18, 6'd20};
      3'd1: row = {6'd26, 6'd28, 6'd21, 6'd35, 6'd19, 6'd22};
      3'd2: row = {6'd31, 6'd33, 6'd24, 6'd42, 6'd23, 6'd26};
      3'd3: row = {6'd33, 6'd35, 6'd26, 6'd45, 6'd25, 6'd28};
      3'd4: row = {6'd38, 6'd40, 6'd30, 6'd51, 6'd28, 6'd32};
      default: row = {6'd43, 6'd46, 6'd34, 6'd58, 6'd32, 6'd36};
    endcase
    if (i == 2'd0 && j == 2'd0) norm8 = row[0];
    else if (i[0] && j[0]) norm8 = row[1];
    else if (i == 2'd2 && j == 2'd2) norm8 = row[2];
    else if ((i == 2'd0 && j[0]) || (i[0] && j == 2'd0)) norm8 = row[3];
    else if ((i == 2'd0 && j == 2'd2) || (i == 2'd2 && j == 2'd0)) norm8 = row[4];
    else norm8 = row[5];
  endfunction

  // ==========================================================================
  // Saturation to the 16-bit range of the transform clauses
  // ==========================================================================
  function automatic logic [COEF_W-1:0] sat16(input logic signed [39:0] value);
    if (value > 40'sd32767) sat16 = 16'h7fff;
    else if (value < -40'sd32768) sat16 = 16'h8000;
    else sat16 = value[COEF_W-1:0];
  endfunction

  function automatic logic over16(input logic signed [39:0] value);
    return (value > 40'sd32767) || (value < -40'sd32768);
  endfunction

endpackage
