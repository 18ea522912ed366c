// ============================================================================
// ids_itq_idct4.sv : 4x4 inverse transform, one block per cycle
// ============================================================================

module ids_itq_idct4
  import ids_pkg::*;
  import ids_itq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input logic [15:0][COEF_W-1:0] in_coef,

    output logic                   out_valid,
    output logic [15:0][OUT_W-1:0] out_res,
    output logic                   out_coded,
    output logic                   range_err
);

  localparam int unsigned WIDE_W = COEF_W + 2;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // One 4-point pass. The first step is e (or g), the second f (or h), each
  // saturated to 16 bits, the raw values kept for the range checker.
  function automatic void pass4(input coef_t x0, input coef_t x1, input coef_t x2, input coef_t x3,
                                output wide_t [3:0] first_raw, output wide_t [3:0] second_raw,
                                output coef_t [3:0] y);
    coef_t [3:0] first;
    first_raw[0] = wide_t'(x0) + wide_t'(x2);
    first_raw[1] = wide_t'(x0) - wide_t'(x2);
    first_raw[2] = (wide_t'(x1) >>> 1) - wide_t'(x3);
    first_raw[3] = wide_t'(x1) + (wide_t'(x3) >>> 1);
    for (int k = 0; k < 4; k++) first[k] = sat16(40'(first_raw[k]));
    second_raw[0] = wide_t'(first[0]) + wide_t'(first[3]);
    second_raw[1] = wide_t'(first[1]) + wide_t'(first[2]);
    second_raw[2] = wide_t'(first[1]) - wide_t'(first[2]);
    second_raw[3] = wide_t'(first[0]) - wide_t'(first[3]);
    for (int k = 0; k < 4; k++) y[k] = sat16(40'(second_raw[k]));
  endfunction

  // ==========================================================================
  // Rows
  // ==========================================================================
  coef_t [15:0] row_out;
  logic         row_over;

  always_comb begin
    row_over = 1'b0;
    for (int i = 0; i < 4; i++) begin
      wide_t [3:0] e_raw;
      wide_t [3:0] f_raw;
      coef_t [3:0] y;
      pass4(in_coef[4*i], in_coef[4*i+1], in_coef[4*i+2], in_coef[4*i+3], e_raw, f_raw, y);
      for (int k = 0; k < 4; k++) begin
        row_out[4*i+k] = y[k];
        if (over16(40'(e_raw[k])) || over16(40'(f_raw[k]))) row_over = 1'b1;
      end
    end
  end

  logic         mid_valid_q;
  coef_t [15:0] mid_q;
  logic         row_over_q;

  always_ff @(posedge clk) begin
    if (!rst_n) mid_valid_q <= 1'b0;
    else mid_valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mid_q      <= row_out;
      row_over_q <= row_over;
    end
  end

  // ==========================================================================
  // Columns and rounding
  // ==========================================================================
  coef_t [15:0]            col_out;
  logic                    col_over;
  logic  [15:0][OUT_W-1:0] res;

  always_comb begin
    col_over = 1'b0;
    for (int j = 0; j < 4; j++) begin
      wide_t [3:0] g_raw;
      wide_t [3:0] h_raw;
      coef_t [3:0] y;
      pass4(mid_q[j], mid_q[4+j], mid_q[8+j], mid_q[12+j], g_raw, h_raw, y);
      for (int k = 0; k < 4; k++) begin
        col_out[4*k+j] = y[k];
        if (over16(40'(g_raw[k])) || over16(40'(h_raw[k]))) col_over = 1'b1;
      end
    end
    for (int p = 0; p < 16; p++) res[p] = OUT_W'((wide_t'(col_out[p]) + wide_t'(32)) >>> 6);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      range_err <= 1'b0;
    end else begin
      out_valid <= mid_valid_q;
      range_err <= mid_valid_q && (col_over || row_over_q);
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid_q) begin
      out_res   <= res;
      out_coded <= (res != '0);
    end
  end

endmodule
