// ============================================================================
// ids_itq_idct8_1d.sv : one-dimensional 8-point inverse transform
// ============================================================================

module ids_itq_idct8_1d
  import ids_pkg::*;
  import ids_itq_pkg::*;
(
    input logic clk,

    // First step, e of a row or h of a column
    input  logic                   load,
    input  logic                   bypass,
    input  logic [7:0][COEF_W-1:0] in_x,
    output logic                   first_over,

    // Second step from the registered first, f and g or k and m
    output logic [7:0][COEF_W-1:0] out_y,
    output logic                   second_over
);

  localparam int unsigned WIDE_W = COEF_W + 3;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // ==========================================================================
  // First step
  // ==========================================================================
  wide_t [7:0] x;
  wide_t [7:0] first_raw;
  coef_t [7:0] first;
  logic        first_any;

  always_comb begin
    for (int k = 0; k < 8; k++) x[k] = wide_t'(coef_t'(in_x[k]));
    first_raw[0] = x[0] + x[4];
    first_raw[1] = -x[3] + x[5] - x[7] - (x[7] >>> 1);
    first_raw[2] = x[0] - x[4];
    first_raw[3] = x[1] + x[7] - x[3] - (x[3] >>> 1);
    first_raw[4] = (x[2] >>> 1) - x[6];
    first_raw[5] = -x[1] + x[7] + x[5] + (x[5] >>> 1);
    first_raw[6] = x[2] + (x[6] >>> 1);
    first_raw[7] = x[3] + x[5] + x[1] + (x[1] >>> 1);
    first_any    = 1'b0;
    for (int k = 0; k < 8; k++) begin
      first[k] = sat16(40'(first_raw[k]));
      if (over16(40'(first_raw[k]))) first_any = 1'b1;
    end
  end

  assign first_over = first_any && !bypass;

  // I_PCM samples pass both steps unchanged
  coef_t [7:0] mid_q;
  logic        bypass_q;

  always_ff @(posedge clk) begin
    if (load) begin
      mid_q    <= bypass ? in_x : first;
      bypass_q <= bypass;
    end
  end

  // ==========================================================================
  // Second step
  // ==========================================================================
  wide_t [7:0] e;
  wide_t [7:0] f_raw;
  coef_t [7:0] f;
  wide_t [7:0] g_raw;
  coef_t [7:0] g;
  logic        second_any;

  always_comb begin
    for (int k = 0; k < 8; k++) e[k] = wide_t'(mid_q[k]);
    f_raw[0]   = e[0] + e[6];
    f_raw[1]   = e[1] + (e[7] >>> 2);
    f_raw[2]   = e[2] + e[4];
    f_raw[3]   = e[3] + (e[5] >>> 2);
    f_raw[4]   = e[2] - e[4];
    f_raw[5]   = (e[3] >>> 2) - e[5];
    f_raw[6]   = e[0] - e[6];
    f_raw[7]   = e[7] - (e[1] >>> 2);
    second_any = 1'b0;
    for (int k = 0; k < 8; k++) begin
      f[k] = sat16(40'(f_raw[k]));
      if (over16(40'(f_raw[k]))) second_any = 1'b1;
    end
    g_raw[0] = wide_t'(f[0]) + wide_t'(f[7]);
    g_raw[1] = wide_t'(f[2]) + wide_t'(f[5]);
    g_raw[2] = wide_t'(f[4]) + wide_t'(f[3]);
    g_raw[3] = wide_t'(f[6]) + wide_t'(f[1]);
    g_raw[4] = wide_t'(f[6]) - wide_t'(f[1]);
    g_raw[5] = wide_t'(f[4]) - wide_t'(f[3]);
    g_raw[6] = wide_t'(f[2]) - wide_t'(f[5]);
    g_raw[7] = wide_t'(f[0]) - wide_t'(f[7]);
    for (int k = 0; k < 8; k++) begin
      g[k] = sat16(40'(g_raw[k]));
      if (over16(40'(g_raw[k]))) second_any = 1'b1;
    end
  end

  assign out_y       = bypass_q ? mid_q : g;
  assign second_over = second_any && !bypass_q;

endmodule
