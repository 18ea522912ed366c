// ============================================================================
// ids_mci_filt_lane.sv : one luma six-tap and chroma bilinear lane
// ============================================================================

module ids_mci_filt_lane
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    localparam int unsigned TAPS      = 6,
    localparam int unsigned LANE_COLS = 3
) (
    input logic clk,

    // V1: window of the lane, six rows from the group's row offset
    input logic                                 in_valid,
    input logic                                 in_lane,
    input logic                                 in_vertical,
    input logic  [     2:0]                     in_frac_cx,
    input logic  [TAPS-1:0][LANE_COLS-1:0][7:0] in_rows,
    input tap1_t [TAPS-1:0]                     in_half,

    // V2: vertical chroma fraction of the step
    input logic       v1_valid,
    input logic [2:0] frac_cy,

    // V3: sample selection of the step
    input logic       v2_valid,
    input logic [1:0] frac_x,
    input logic [1:0] frac_y,
    input logic       fill,
    input logic       chroma,

    output logic       out_lane,
    output logic [7:0] out_pix
);

  function automatic tap1_t six_tap(input logic [7:0] e, input logic [7:0] f, input logic [7:0] g,
                                    input logic [7:0] h, input logic [7:0] i, input logic [7:0] j);
    logic signed [TAP1_W:0] outer;
    logic signed [TAP1_W:0] inner;
    logic signed [TAP1_W:0] centre;
    outer  = (TAP1_W + 1)'(e) + (TAP1_W + 1)'(j);
    inner  = (TAP1_W + 1)'(f) + (TAP1_W + 1)'(i);
    centre = (TAP1_W + 1)'(g) + (TAP1_W + 1)'(h);
    return TAP1_W'(outer - (inner <<< 2) - inner + (centre <<< 4) + (centre <<< 2));
  endfunction

  function automatic logic [7:0] clip1(input logic signed [TAP2_W-1:0] v);
    if (v < 0) return 8'd0;
    if (v > 255) return 8'd255;
    return 8'(v);
  endfunction

  // Rounded half sample of one six-tap sum, (x + 16) >> 5 clipped
  function automatic logic [7:0] half_sample(input tap1_t v);
    logic signed [TAP1_W:0] sum;
    sum = (TAP1_W + 1)'(v) + (TAP1_W + 1)'(16);
    return clip1(TAP2_W'(sum >>> 5));
  endfunction

  function automatic logic [7:0] average(input logic [7:0] a, input logic [7:0] b);
    return 8'((9'(a) + 9'(b) + 9'd1) >> 1);
  endfunction

  // Window rows of G and M under a vertical fraction, row 0 without
  localparam int unsigned ROW_G = 3;
  localparam int unsigned ROW_M = 2;

  // ==========================================================================
  // V1: vertical sums of samples h1 and m1, pair sums of b1
  // ==========================================================================
  // Chroma is weighted across each row first, (8 - xFrac) A + xFrac B, and
  // down in V2, the older row 1 being the upper one. The two steps give the
  // same sum as the four corner weights of the standard.
  typedef logic signed [TAP1_W+1:0] pair_t;
  typedef logic signed [12:0] chroma_t;
  typedef logic signed [16:0] csum_t;

  logic          v1_lane;
  tap1_t         v1_h1;
  tap1_t         v1_m1;
  tap1_t         v1_b1;
  tap1_t         v1_s1;
  pair_t         v1_pair_outer;
  pair_t         v1_pair_inner;
  pair_t         v1_pair_centre;
  logic    [7:0] v1_g;
  logic    [7:0] v1_h;
  logic    [7:0] v1_m;
  chroma_t [1:0] v1_across;

  logic    [2:0] grow;
  logic    [2:0] mrow;

  assign grow = in_vertical ? 3'(ROW_G) : 3'd0;
  assign mrow = in_vertical ? 3'(ROW_M) : 3'd0;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      v1_lane <= in_lane;
      v1_h1 <= six_tap(
          in_rows[5][0], in_rows[4][0], in_rows[3][0], in_rows[2][0], in_rows[1][0], in_rows[0][0]
      );
      v1_m1 <= six_tap(
          in_rows[5][1], in_rows[4][1], in_rows[3][1], in_rows[2][1], in_rows[1][1], in_rows[0][1]
      );
      v1_pair_outer <= pair_t'(in_half[5]) + pair_t'(in_half[0]);
      v1_pair_inner <= pair_t'(in_half[4]) + pair_t'(in_half[1]);
      v1_pair_centre <= pair_t'(in_half[3]) + pair_t'(in_half[2]);
      v1_b1 <= in_half[grow];
      v1_s1 <= in_half[mrow];
      v1_g <= in_rows[grow][0];
      v1_h <= in_rows[grow][1];
      v1_m <= in_rows[mrow][0];
      for (int r = 0; r < 2; r++) begin
        v1_across[r] <= (chroma_t'(in_rows[r][0]) <<< 3) + chroma_t'($signed({1'b0, in_frac_cx})) *
            (chroma_t'(in_rows[r][2]) - chroma_t'(in_rows[r][0]));
      end
    end
  end

  // ==========================================================================
  // V2: centre sum j1 at full range, rounded half samples, chroma
  // ==========================================================================
  logic        v2_lane;
  tap2_t       v2_j1;
  logic  [7:0] v2_b;
  logic  [7:0] v2_s;
  logic  [7:0] v2_hh;
  logic  [7:0] v2_mm;
  logic  [7:0] v2_g;
  logic  [7:0] v2_h;
  logic  [7:0] v2_m;
  logic  [7:0] v2_chroma;

  tap2_t       j1;
  csum_t       chroma_sum;

  always_comb begin
    tap2_t outer;
    tap2_t inner;
    tap2_t centre;
    outer = tap2_t'(v1_pair_outer);
    inner = tap2_t'(v1_pair_inner);
    centre = tap2_t'(v1_pair_centre);
    j1 = outer - (inner <<< 2) - inner + (centre <<< 4) + (centre <<< 2);
    chroma_sum = (csum_t'(v1_across[1]) <<< 3) + csum_t'($signed({1'b0, frac_cy})) *
        (csum_t'(v1_across[0]) - csum_t'(v1_across[1])) + csum_t'(32);
  end

  always_ff @(posedge clk) begin
    if (v1_valid) begin
      v2_lane   <= v1_lane;
      v2_j1     <= j1;
      v2_b      <= half_sample(v1_b1);
      v2_s      <= half_sample(v1_s1);
      v2_hh     <= half_sample(v1_h1);
      v2_mm     <= half_sample(v1_m1);
      v2_g      <= v1_g;
      v2_h      <= v1_h;
      v2_m      <= v1_m;
      v2_chroma <= 8'(chroma_sum >>> 6);
    end
  end

  // ==========================================================================
  // V3: quarter-sample selection, Table 8-12
  // ==========================================================================
  // Every position is the rounded mean of two samples, a full or half sample
  // taken twice where the table names one, so one adder serves all sixteen.
  logic [7:0] j;
  logic [7:0] first;
  logic [7:0] second;
  logic [7:0] pix;

  always_comb begin
    j = clip1((v2_j1 + 512) >>> 10);
    unique case ({
      frac_x, frac_y
    })
      4'b00_00: {first, second} = {v2_g, v2_g};
      4'b00_01: {first, second} = {v2_g, v2_hh};
      4'b00_10: {first, second} = {v2_hh, v2_hh};
      4'b00_11: {first, second} = {v2_m, v2_hh};
      4'b01_00: {first, second} = {v2_g, v2_b};
      4'b01_01: {first, second} = {v2_b, v2_hh};
      4'b01_10: {first, second} = {v2_hh, j};
      4'b01_11: {first, second} = {v2_hh, v2_s};
      4'b10_00: {first, second} = {v2_b, v2_b};
      4'b10_01: {first, second} = {v2_b, j};
      4'b10_10: {first, second} = {j, j};
      4'b10_11: {first, second} = {j, v2_s};
      4'b11_00: {first, second} = {v2_h, v2_b};
      4'b11_01: {first, second} = {v2_b, v2_mm};
      4'b11_10: {first, second} = {j, v2_mm};
      default:  {first, second} = {v2_mm, v2_s};
    endcase
    pix = average(first, second);
    if (fill) pix = 8'd128;
    else if (chroma) pix = v2_chroma;
  end

  always_ff @(posedge clk) begin
    if (v2_valid) begin
      out_lane <= v2_lane;
      out_pix  <= pix;
    end
  end

endmodule
