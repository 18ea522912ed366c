// ============================================================================
// ids_ipr_setup.sv : per-macroblock DC and plane parameters
// ============================================================================

// Free-running pipeline over the neighbour registers. The results are valid
// SETUP_CYCLES after the neighbours last changed and hold while they are
// stable. Plane 0 is luma, planes 1 and 2 are Cb and Cr.
module ids_ipr_setup
  import ids_pkg::*;
#(
    localparam int unsigned PLANE_W = 20,
    localparam int unsigned SLOPE_W = 14
) (
    input  logic                          clk,
    input  logic                          avail_a,
    input  logic [ 1:0]                   avail_a_c,
    input  logic                          avail_b,
    input  logic [15:0][        7:0]      nb_top,
    input  logic [15:0][        7:0]      nb_left,
    input  logic [ 7:0]                   nb_corner,
    input  logic [ 1:0][        7:0][7:0] nb_top_c,
    input  logic [ 1:0][        7:0][7:0] nb_left_c,
    input  logic [ 1:0][        7:0]      nb_corner_c,
    output logic [ 7:0]                   dc16,
    output logic [ 1:0][        3:0][7:0] dc_c,
    output logic [ 2:0][PLANE_W-1:0]      plane_base,
    output logic [ 2:0][SLOPE_W-1:0]      plane_b,
    output logic [ 2:0][SLOPE_W-1:0]      plane_c,
    output logic [ 2:0][PLANE_W-1:0]      plane_b3,
    output logic [ 2:0][PLANE_W-1:0]      plane_c3,
    output logic [ 2:0][PLANE_W-1:0]      plane_b12,
    output logic [ 2:0][PLANE_W-1:0]      plane_c12
);

  localparam int unsigned GRAD_W = 18;

  // ==========================================================================
  // Stage 1: gradients and DC values
  // ==========================================================================
  logic signed [2:0][GRAD_W-1:0] grad_h;
  logic signed [2:0][GRAD_W-1:0] grad_v;
  logic        [2:0][       9:0] corner_sum;

  function automatic logic [7:0] dc4(input logic use_a, input logic use_b, input logic [9:0] sum_a,
                                     input logic [9:0] sum_b);
    logic [10:0] both;
    both = 11'(sum_a) + 11'(sum_b);
    if (use_a && use_b) return 8'((both + 11'd4) >> 3);
    if (use_a) return 8'((sum_a + 10'd2) >> 2);
    if (use_b) return 8'((sum_b + 10'd2) >> 2);
    return 8'd128;
  endfunction

  always_ff @(posedge clk) begin
    logic signed [GRAD_W-1:0] h;
    logic signed [GRAD_W-1:0] v;
    logic        [      12:0] sum_top;
    logic        [      12:0] sum_left;
    logic        [       9:0] top_lo;
    logic        [       9:0] top_hi;
    logic        [       9:0] left_lo;
    logic        [       9:0] left_hi;

    // Luma
    h = '0;
    v = '0;
    for (int k = 0; k < 8; k++) begin
      h = h + GRAD_W'(k + 1) * (GRAD_W'(nb_top[8+k]) - GRAD_W'((k == 7) ? nb_corner : nb_top[6-k]));
      v = v + GRAD_W'(k + 1) * (GRAD_W'(nb_left[8+k]) - GRAD_W'((k == 7) ? nb_corner : nb_left[6-k]));
    end
    grad_h[0]     <= h;
    grad_v[0]     <= v;
    corner_sum[0] <= 10'(nb_top[15]) + 10'(nb_left[15]);

    sum_top  = '0;
    sum_left = '0;
    for (int k = 0; k < 16; k++) begin
      sum_top  = sum_top + 13'(nb_top[k]);
      sum_left = sum_left + 13'(nb_left[k]);
    end
    if (avail_a && avail_b) dc16 <= 8'((13'(sum_top) + 13'(sum_left) + 13'd16) >> 5);
    else if (avail_a) dc16 <= 8'((sum_left + 13'd8) >> 4);
    else if (avail_b) dc16 <= 8'((sum_top + 13'd8) >> 4);
    else dc16 <= 8'd128;

    // Chroma
    for (int c = 0; c < 2; c++) begin
      h = '0;
      v = '0;
      for (int k = 0; k < 4; k++) begin
        h = h + GRAD_W'(k + 1) * (GRAD_W'(nb_top_c[c][4+k]) -
                                  GRAD_W'((k == 3) ? nb_corner_c[c] : nb_top_c[c][2-k]));
        v = v + GRAD_W'(k + 1) * (GRAD_W'(nb_left_c[c][4+k]) -
                                  GRAD_W'((k == 3) ? nb_corner_c[c] : nb_left_c[c][2-k]));
      end
      grad_h[c+1]     <= h;
      grad_v[c+1]     <= v;
      corner_sum[c+1] <= 10'(nb_top_c[c][7]) + 10'(nb_left_c[c][7]);

      top_lo  = 10'(nb_top_c[c][0]) + 10'(nb_top_c[c][1]) + 10'(nb_top_c[c][2]) + 10'(nb_top_c[c][3]);
      top_hi  = 10'(nb_top_c[c][4]) + 10'(nb_top_c[c][5]) + 10'(nb_top_c[c][6]) + 10'(nb_top_c[c][7]);
      left_lo = 10'(nb_left_c[c][0]) + 10'(nb_left_c[c][1]) + 10'(nb_left_c[c][2]) +
          10'(nb_left_c[c][3]);
      left_hi = 10'(nb_left_c[c][4]) + 10'(nb_left_c[c][5]) + 10'(nb_left_c[c][6]) +
          10'(nb_left_c[c][7]);

      // Corner blocks use both edges, the others prefer their own edge. The
      // two halves of the left column are available separately.
      dc_c[c][0] <= dc4(avail_a_c[0], avail_b, left_lo, top_lo);
      dc_c[c][1] <= dc4(!avail_b && avail_a_c[0], avail_b, left_lo, top_hi);
      dc_c[c][2] <= dc4(avail_a_c[1], !avail_a_c[1] && avail_b, left_hi, top_lo);
      dc_c[c][3] <= dc4(avail_a_c[1], avail_b, left_hi, top_hi);
    end
  end

  // ==========================================================================
  // Stage 2: slopes
  // ==========================================================================
  logic signed [2:0][SLOPE_W-1:0] slope_b;
  logic signed [2:0][SLOPE_W-1:0] slope_c;
  logic signed [2:0][PLANE_W-1:0] offset_a;

  always_ff @(posedge clk) begin
    logic signed [GRAD_W+3:0] scaled_h;
    logic signed [GRAD_W+3:0] scaled_v;
    for (int p = 0; p < 3; p++) begin
      if (p == 0) begin
        scaled_h = (GRAD_W + 4)'(signed'(grad_h[p])) * 5 + 32;
        scaled_v = (GRAD_W + 4)'(signed'(grad_v[p])) * 5 + 32;
      end else begin
        scaled_h = (GRAD_W + 4)'(signed'(grad_h[p])) * 34 + 32;
        scaled_v = (GRAD_W + 4)'(signed'(grad_v[p])) * 34 + 32;
      end
      slope_b[p]  <= SLOPE_W'(scaled_h >>> 6);
      slope_c[p]  <= SLOPE_W'(scaled_v >>> 6);
      offset_a[p] <= PLANE_W'({corner_sum[p], 4'b0000}) + PLANE_W'(16);
    end
  end

  // ==========================================================================
  // Stage 3: origin and step multiples
  // ==========================================================================
  always_ff @(posedge clk) begin
    logic signed [PLANE_W-1:0] b;
    logic signed [PLANE_W-1:0] c;
    for (int p = 0; p < 3; p++) begin
      b = PLANE_W'(signed'(slope_b[p]));
      c = PLANE_W'(signed'(slope_c[p]));
      // Origin at sample (0, 0): luma centre is (7, 7), chroma (3, 3)
      if (p == 0) plane_base[p] <= offset_a[p] - 7 * b - 7 * c;
      else plane_base[p] <= offset_a[p] - 3 * b - 3 * c;
      plane_b[p]   <= slope_b[p];
      plane_c[p]   <= slope_c[p];
      plane_b3[p]  <= 3 * b;
      plane_c3[p]  <= 3 * c;
      plane_b12[p] <= 12 * b;
      plane_c12[p] <= 12 * c;
    end
  end

endmodule
