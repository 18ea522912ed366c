// ============================================================================
// ids_ipr_nxn.sv : Intra 4x4 and 8x8 sample prediction, one 4x4 block
// ============================================================================

// The edge array holds the neighbours in one line: a replicated end, the left
// column from bottom to top, the corner, the top and top-right row, and a
// replicated end. Every directional mode then reads one 3-tap or 2-tap filter
// output of that line, at an index given by the sample position.
module ids_ipr_nxn
  import ids_pkg::*;
#(
    localparam int unsigned EDGE_N = 27
) (
    input  logic     [EDGE_N-1:0][7:0] edge_pix,
    input  logic                       size8,
    input  logic     [       3:0]      mode,
    input  logic     [       1:0]      sub_blk,
    input  logic                       top_avail,
    input  logic                       left_avail,
    output blk_pix_t                   pred
);

  // ==========================================================================
  // Mode numbers and sample sources
  // ==========================================================================
  localparam logic [3:0] MODE_V = 4'd0;
  localparam logic [3:0] MODE_H = 4'd1;
  localparam logic [3:0] MODE_DC = 4'd2;
  localparam logic [3:0] MODE_DDL = 4'd3;
  localparam logic [3:0] MODE_DDR = 4'd4;
  localparam logic [3:0] MODE_VR = 4'd5;
  localparam logic [3:0] MODE_HD = 4'd6;
  localparam logic [3:0] MODE_VL = 4'd7;
  localparam logic [3:0] MODE_HU = 4'd8;

  localparam logic [1:0] SRC_EDGE = 2'd0;
  localparam logic [1:0] SRC_F3 = 2'd1;
  localparam logic [1:0] SRC_F2 = 2'd2;
  localparam logic [1:0] SRC_DC = 2'd3;

  localparam int unsigned IDX_W = 5;

  // Source and edge index of sample (x, y) of an n x n block
  function automatic logic [IDX_W+1:0] pick(input logic [3:0] pick_mode, input logic is8,
                                            input logic [2:0] x, input logic [2:0] y);
    int               n;
    int               xi;
    int               yi;
    int               z;
    logic [IDX_W-1:0] k;
    logic [      1:0] src;
    n   = is8 ? 8 : 4;
    xi  = int'(x);
    yi  = int'(y);
    src = SRC_F3;
    k   = '0;
    case (pick_mode)
      MODE_V: begin
        src = SRC_EDGE;
        k   = IDX_W'(n + 2 + xi);
      end
      MODE_H: begin
        src = SRC_EDGE;
        k   = IDX_W'(n - yi);
      end
      MODE_DC:  src = SRC_DC;
      MODE_DDL: k = IDX_W'(n + 3 + xi + yi);
      MODE_DDR: k = IDX_W'(n + 1 + xi - yi);
      MODE_VR: begin
        z = 2 * xi - yi;
        if (z >= 0) begin
          src = z[0] ? SRC_F3 : SRC_F2;
          k   = IDX_W'(n + 1 + xi - (yi >> 1));
        end else if (z == -1) begin
          k = IDX_W'(n + 1);
        end else begin
          k = IDX_W'(n + 2 + 2 * xi - yi);
        end
      end
      MODE_HD: begin
        z = 2 * yi - xi;
        if (z >= 0 && !z[0]) begin
          src = SRC_F2;
          k   = IDX_W'(n - yi + (xi >> 1));
        end else if (z >= 0) begin
          k = IDX_W'(n + 1 - yi + (xi >> 1));
        end else if (z == -1) begin
          k = IDX_W'(n + 1);
        end else begin
          k = IDX_W'(n + xi - 2 * yi);
        end
      end
      MODE_VL: begin
        src = yi[0] ? SRC_F3 : SRC_F2;
        k   = IDX_W'(yi[0] ? n + 3 + xi + (yi >> 1) : n + 2 + xi + (yi >> 1));
      end
      MODE_HU: begin
        z = xi + 2 * yi;
        if (z <= 2 * n - 3) begin
          src = z[0] ? SRC_F3 : SRC_F2;
          k   = IDX_W'(n - 1 - yi - (xi >> 1));
        end else begin
          src = SRC_EDGE;
          k   = IDX_W'(1);
        end
      end
      default:  src = SRC_DC;
    endcase
    return {src, k};
  endfunction

  // ==========================================================================
  // Filtered edge
  // ==========================================================================
  logic [EDGE_N-1:0][7:0] tap3;
  logic [EDGE_N-1:0][7:0] tap2;

  always_comb begin
    tap3 = '0;
    tap2 = '0;
    for (int k = 1; k < EDGE_N - 1; k++) begin
      tap3[k] = 8'((10'(edge_pix[k-1]) + 10'({edge_pix[k], 1'b0}) + 10'(edge_pix[k+1]) + 10'd2) >> 2);
    end
    for (int k = 0; k < EDGE_N - 1; k++) begin
      tap2[k] = 8'((9'(edge_pix[k]) + 9'(edge_pix[k+1]) + 9'd1) >> 1);
    end
  end

  // ==========================================================================
  // DC value
  // ==========================================================================
  logic [10:0] sum_left;
  logic [10:0] sum_top;
  logic [11:0] sum_both;
  logic [ 7:0] dc;

  always_comb begin
    sum_left = '0;
    sum_top  = '0;
    for (int k = 0; k < 8; k++) begin
      if (size8) begin
        sum_left = sum_left + 11'(edge_pix[1+k]);
        sum_top  = sum_top + 11'(edge_pix[10+k]);
      end else if (k < 4) begin
        sum_left = sum_left + 11'(edge_pix[1+k]);
        sum_top  = sum_top + 11'(edge_pix[6+k]);
      end
    end
    sum_both = 12'(sum_left) + 12'(sum_top);

    if (top_avail && left_avail) begin
      dc = size8 ? 8'((sum_both + 12'd8) >> 4) : 8'((sum_both + 12'd4) >> 3);
    end else if (left_avail) begin
      dc = size8 ? 8'((sum_left + 11'd4) >> 3) : 8'((sum_left + 11'd2) >> 2);
    end else if (top_avail) begin
      dc = size8 ? 8'((sum_top + 11'd4) >> 3) : 8'((sum_top + 11'd2) >> 2);
    end else begin
      dc = 8'd128;
    end
  end

  // ==========================================================================
  // Sample selection
  // ==========================================================================
  always_comb begin
    logic [IDX_W+1:0] sel;
    logic [      2:0] x;
    logic [      2:0] y;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) begin
        x   = {size8 & sub_blk[0], 2'(i)};
        y   = {size8 & sub_blk[1], 2'(j)};
        sel = pick(mode, size8, x, y);
        case (sel[IDX_W+1:IDX_W])
          SRC_EDGE: pred[j*4+i] = edge_pix[sel[IDX_W-1:0]];
          SRC_F3:   pred[j*4+i] = tap3[sel[IDX_W-1:0]];
          SRC_F2:   pred[j*4+i] = tap2[sel[IDX_W-1:0]];
          default:  pred[j*4+i] = dc;
        endcase
      end
    end
  end

endmodule
