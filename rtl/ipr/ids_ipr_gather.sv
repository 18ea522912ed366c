// ============================================================================
// ids_ipr_gather.sv : neighbour edge of an intra 4x4 or 8x8 block
// ============================================================================

module ids_ipr_gather
  import ids_pkg::*;
#(
    localparam int unsigned EDGE_N = 27
) (
    input  logic                   size8,
    input  logic [       3:0]      blk,
    input  logic [      15:0]      avail_a,
    input  logic                   avail_b,
    input  logic                   avail_c,
    input  logic                   avail_d,
    input  logic [      15:0][7:0] nb_top,
    input  logic [       7:0][7:0] nb_topright,
    input  logic [      15:0][7:0] nb_left,
    input  logic [       7:0]      nb_corner,
    input  logic [      15:0][7:0] row_buf,
    input  logic [      15:0][7:0] col_buf,
    input  logic [      15:0][7:0] corner_buf,
    output logic [EDGE_N-1:0][7:0] edge_pix,
    output logic                   top_avail,
    output logic                   left_avail
);

  // ==========================================================================
  // Block position and availability
  // ==========================================================================
  logic [1:0] bx;
  logic [1:0] by;
  logic       corner_avail;
  logic       right_avail;

  assign bx = {blk[2], blk[0]};
  assign by = {blk[3], blk[1]};

  // Above-right of blocks 3, 7, 11, 13 and 15 is not yet decoded or lies in
  // the macroblock to the right.
  // Left rows carry their own availability, and a block's left edge is
  // available only if all its rows are.
  logic [3:0] left_rows_ok;
  logic       left_row_above_ok;

  always_comb begin
    for (int k = 0; k < 4; k++) left_rows_ok[k] = &avail_a[4*k+:4];
    left_row_above_ok = (by == 2'd0) ? avail_d : avail_a[4'({by, 2'b00})-4'd1];
  end

  always_comb begin
    top_avail = (by == 2'd0) ? avail_b : 1'b1;
    if (bx != 2'd0) left_avail = 1'b1;
    else if (size8) left_avail = left_rows_ok[by] && left_rows_ok[by+2'd1];
    else left_avail = left_rows_ok[by];
    corner_avail = (bx == 2'd0) ? left_row_above_ok : ((by == 2'd0) ? avail_b : 1'b1);
    if (size8) begin
      case (blk[3:2])
        2'd0:    right_avail = avail_b;
        2'd1:    right_avail = avail_c;
        2'd2:    right_avail = 1'b1;
        default: right_avail = 1'b0;
      endcase
    end else begin
      case (blk)
        4'd0, 4'd1, 4'd4:                right_avail = avail_b;
        4'd5:                            right_avail = avail_c;
        4'd3, 4'd7, 4'd11, 4'd13, 4'd15: right_avail = 1'b0;
        default:                         right_avail = 1'b1;
      endcase
    end
  end

  // ==========================================================================
  // Raw neighbours
  // ==========================================================================
  logic [31:0][7:0] above;
  logic [15:0][7:0] beside;
  logic [15:0][7:0] top;
  logic [ 7:0][7:0] left;
  logic [ 7:0]      corner;

  always_comb begin
    above  = (by == 2'd0) ? {64'd0, nb_topright, nb_top} : {128'd0, row_buf};
    beside = (bx == 2'd0) ? nb_left : col_buf;

    for (int i = 0; i < 16; i++) begin
      top[i] = above[5'({bx, 2'b00})+5'(i)];
    end
    for (int j = 0; j < 8; j++) begin
      left[j] = left_avail ? beside[4'({by, 2'b00})+4'(j)] : 8'd128;
    end

    // Top-right substitution by the last top sample. An 8x8 block without
    // its top row is substituted as well, so its whole top line stays at
    // 128 and the reference filter cannot carry top-right samples into it.
    for (int i = 4; i < 16; i++) begin
      if ((!right_avail || (size8 && !top_avail)) && (size8 ? i >= 8 : i < 8)) begin
        top[i] = size8 ? top[7] : top[3];
      end
    end

    if (by == 2'd0) begin
      corner = (bx == 2'd0) ? nb_corner : nb_top[4'({bx, 2'b00})-4'd1];
    end else begin
      corner = (bx == 2'd0) ? nb_left[4'({by, 2'b00})-4'd1] : corner_buf[4'({by-2'd1, bx-2'd1})];
    end
    if (!corner_avail) corner = 8'd128;
  end

  // ==========================================================================
  // Edge line and 8x8 reference filter
  // ==========================================================================
  logic [EDGE_N-1:0][7:0] raw;
  logic [EDGE_N-1:0][7:0] filtered;
  logic                   link_left;
  logic                   link_top;

  always_comb begin
    raw = '0;
    if (size8) begin
      raw[0] = left[7];
      for (int j = 0; j < 8; j++) raw[8-j] = left[j];
      raw[9] = corner;
      for (int i = 0; i < 16; i++) raw[10+i] = top[i];
      raw[26] = top[15];
    end else begin
      raw[0] = left[3];
      for (int j = 0; j < 4; j++) raw[4-j] = left[j];
      raw[5] = corner;
      for (int i = 0; i < 8; i++) raw[6+i] = top[i];
      raw[14] = top[7];
    end
  end

  // The filter uses the sample itself in place of an unavailable neighbour
  // across the corner, which yields the standard's special end cases.
  assign link_left = left_avail && corner_avail;
  assign link_top  = corner_avail && top_avail;

  always_comb begin
    logic [7:0] lo;
    logic [7:0] hi;
    filtered = '0;
    for (int k = 1; k < EDGE_N - 1; k++) begin
      lo = raw[k-1];
      hi = raw[k+1];
      if ((k == 9 && !link_left) || (k == 10 && !link_top)) lo = raw[k];
      if ((k == 8 && !link_left) || (k == 9 && !link_top)) hi = raw[k];
      filtered[k] = 8'((10'(lo) + 10'({raw[k], 1'b0}) + 10'(hi) + 10'd2) >> 2);
    end
    filtered[0]        = filtered[1];
    filtered[EDGE_N-1] = filtered[EDGE_N-2];
  end

  assign edge_pix = size8 ? filtered : raw;

endmodule
