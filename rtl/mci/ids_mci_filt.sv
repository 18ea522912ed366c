// ============================================================================
// ids_mci_filt.sv : luma six-tap and chroma bilinear sample lanes
// ============================================================================

module ids_mci_filt
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned LANES = mci_pixels(SMALL)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               step_valid,
    input  step_t                                              step,
    input  ref_row_t [WIN_ROWS-1:0]                            rows,
    input  logic     [WIN_ROWS-1:0][HALF_COLS-1:0][TAP1_W-1:0] half,
    output logic                                               out_valid,
    output step_t                                              out_step,
    output logic     [   LANES-1:0]                            out_lane,
    output logic     [   LANES-1:0][          7:0]             out_pix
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

  function automatic logic [7:0] average(input logic [7:0] a, input logic [7:0] b);
    return 8'((9'(a) + 9'(b) + 9'd1) >> 1);
  endfunction

  // ==========================================================================
  // V1: taps, vertical sums of samples, pair sums of b1
  // ==========================================================================
  typedef logic signed [TAP1_W+1:0] pair_t;

  logic                        v1_valid;
  step_t                       v1_step;
  logic  [LANES-1:0]           v1_lane;
  tap1_t [LANES-1:0]           v1_h1;
  tap1_t [LANES-1:0]           v1_m1;
  tap1_t [LANES-1:0]           v1_b1;
  tap1_t [LANES-1:0]           v1_s1;
  pair_t [LANES-1:0]           v1_pair_outer;
  pair_t [LANES-1:0]           v1_pair_inner;
  pair_t [LANES-1:0]           v1_pair_centre;
  logic  [LANES-1:0][7:0]      v1_g;
  logic  [LANES-1:0][7:0]      v1_h;
  logic  [LANES-1:0][7:0]      v1_m;
  logic  [LANES-1:0][3:0][7:0] v1_corner;
  logic  [      3:0][6:0]      v1_corner_weight;

  always_ff @(posedge clk) begin
    if (!rst_n) v1_valid <= 1'b0;
    else v1_valid <= step_valid;
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      v1_step <= step;
      v1_corner_weight[0] <= (7'd8 - 7'(step.frac_cx)) * (7'd8 - 7'(step.frac_cy));
      v1_corner_weight[1] <= 7'(step.frac_cx) * (7'd8 - 7'(step.frac_cy));
      v1_corner_weight[2] <= (7'd8 - 7'(step.frac_cx)) * 7'(step.frac_cy);
      v1_corner_weight[3] <= 7'(step.frac_cx) * 7'(step.frac_cy);
      for (int i = 0; i < LANES; i++) begin
        logic       group;
        logic [4:0] col;
        int         off;
        int         gcol;
        int         grow;
        int         mrow;
        group = lane_group(step.group_valid[1], LANES, i);
        col   = lane_col(step.group_valid[1], step.chunk, LANES, i);
        off   = int'(step.group_off[group]);
        gcol  = int'(col) + (step.frac_x != 2'd0 ? 2 : 0);
        grow  = step.frac_y != 2'd0 ? off + 3 : off;
        mrow  = step.frac_y != 2'd0 ? off + 2 : off;

        v1_lane[i] <= step.group_valid[group] && col < step.ncols;
        v1_h1[i] <= six_tap(
            rows[off+5][gcol],
            rows[off+4][gcol],
            rows[off+3][gcol],
            rows[off+2][gcol],
            rows[off+1][gcol],
            rows[off][gcol]
        );
        v1_m1[i] <= six_tap(
            rows[off+5][gcol+1],
            rows[off+4][gcol+1],
            rows[off+3][gcol+1],
            rows[off+2][gcol+1],
            rows[off+1][gcol+1],
            rows[off][gcol+1]
        );
        v1_pair_outer[i] <= pair_t'($signed(half[off+5][col])) + pair_t'($signed(half[off][col]));
        v1_pair_inner[i] <= pair_t'($signed(half[off+4][col])) + pair_t'($signed(half[off+1][col]));
        v1_pair_centre[i] <= pair_t'($signed(
            half[off+3][col]
        )) + pair_t'($signed(
            half[off+2][col]
        ));
        v1_b1[i] <= half[grow][col];
        v1_s1[i] <= half[mrow][col];
        v1_g[i] <= rows[grow][gcol];
        v1_h[i] <= rows[grow][gcol+1];
        v1_m[i] <= rows[mrow][gcol];
        v1_corner[i] <= {rows[off][col+2], rows[off][col], rows[off+1][col+2], rows[off+1][col]};
      end
    end
  end

  // ==========================================================================
  // V2: centre sum j1 at full range, rounded half samples, chroma
  // ==========================================================================
  logic                   v2_valid;
  step_t                  v2_step;
  logic  [LANES-1:0]      v2_lane;
  tap2_t [LANES-1:0]      v2_j1;
  logic  [LANES-1:0][7:0] v2_b;
  logic  [LANES-1:0][7:0] v2_s;
  logic  [LANES-1:0][7:0] v2_hh;
  logic  [LANES-1:0][7:0] v2_mm;
  logic  [LANES-1:0][7:0] v2_g;
  logic  [LANES-1:0][7:0] v2_h;
  logic  [LANES-1:0][7:0] v2_m;
  logic  [LANES-1:0][7:0] v2_chroma;

  tap2_t [LANES-1:0]      j1;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      tap2_t outer;
      tap2_t inner;
      tap2_t centre;
      outer  = tap2_t'(v1_pair_outer[i]);
      inner  = tap2_t'(v1_pair_inner[i]);
      centre = tap2_t'(v1_pair_centre[i]);
      j1[i]  = outer - (inner <<< 2) - inner + (centre <<< 4) + (centre <<< 2);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) v2_valid <= 1'b0;
    else v2_valid <= v1_valid;
  end

  always_ff @(posedge clk) begin
    if (v1_valid) begin
      v2_step <= v1_step;
      v2_lane <= v1_lane;
      v2_j1   <= j1;
      for (int i = 0; i < LANES; i++) begin
        logic [13:0] sum;
        v2_b[i]  <= clip1((tap2_t'(v1_b1[i]) + 16) >>> 5);
        v2_s[i]  <= clip1((tap2_t'(v1_s1[i]) + 16) >>> 5);
        v2_hh[i] <= clip1((tap2_t'(v1_h1[i]) + 16) >>> 5);
        v2_mm[i] <= clip1((tap2_t'(v1_m1[i]) + 16) >>> 5);
        v2_g[i]  <= v1_g[i];
        v2_h[i]  <= v1_h[i];
        v2_m[i]  <= v1_m[i];
        sum = 14'(16'(v1_corner_weight[0]) * 16'(v1_corner[i][0])
                  + 16'(v1_corner_weight[1]) * 16'(v1_corner[i][1])
                  + 16'(v1_corner_weight[2]) * 16'(v1_corner[i][2])
                  + 16'(v1_corner_weight[3]) * 16'(v1_corner[i][3]) + 16'd32);
        v2_chroma[i] <= 8'(sum >> 6);
      end
    end
  end

  // ==========================================================================
  // V3: quarter-sample selection, Table 8-12
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= v2_valid;
  end

  always_ff @(posedge clk) begin
    if (v2_valid) begin
      out_step <= v2_step;
      out_lane <= v2_lane;
      for (int i = 0; i < LANES; i++) begin
        logic [7:0] j;
        logic [7:0] p;
        j = clip1((v2_j1[i] + 512) >>> 10);
        unique case ({
          v2_step.frac_x, v2_step.frac_y
        })
          4'b00_00: p = v2_g[i];
          4'b00_01: p = average(v2_g[i], v2_hh[i]);
          4'b00_10: p = v2_hh[i];
          4'b00_11: p = average(v2_m[i], v2_hh[i]);
          4'b01_00: p = average(v2_g[i], v2_b[i]);
          4'b01_01: p = average(v2_b[i], v2_hh[i]);
          4'b01_10: p = average(v2_hh[i], j);
          4'b01_11: p = average(v2_hh[i], v2_s[i]);
          4'b10_00: p = v2_b[i];
          4'b10_01: p = average(v2_b[i], j);
          4'b10_10: p = j;
          4'b10_11: p = average(j, v2_s[i]);
          4'b11_00: p = average(v2_h[i], v2_b[i]);
          4'b11_01: p = average(v2_b[i], v2_mm[i]);
          4'b11_10: p = average(j, v2_mm[i]);
          default:  p = average(v2_mm[i], v2_s[i]);
        endcase
        if (v2_step.fill) p = 8'd128;
        else if (v2_step.chroma) p = v2_chroma[i];
        out_pix[i] <= p;
      end
    end
  end

endmodule
