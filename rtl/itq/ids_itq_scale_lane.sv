// ============================================================================
// ids_itq_scale_lane.sv : one lane of level scaling and rounding
// ============================================================================

module ids_itq_scale_lane
  import ids_pkg::*;
  import ids_itq_pkg::*;
#(
    parameter  bit          SMALL  = 1'b0,
    localparam int unsigned BEATS  = itq_cycles_per_blk(SMALL),
    localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,

    // Level and factor of the position served in this beat
    input logic                     load,
    input logic        [BEAT_W-1:0] beat,
    input logic signed [COEF_W-1:0] value,
    input logic        [  LS_W-1:0] factor,

    // Shift of the scaling formula, common to every lane
    input logic [SHIFT_W-1:0] left,
    input logic [SHIFT_W-1:0] right,
    input logic               round,

    // One level per beat of the block
    output logic [BEATS-1:0][COEF_W-1:0] level,
    output logic [BEATS-1:0]             over
);

  localparam int unsigned SH_W = PROD_W + 5;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SH_W-1:0] shift_t;

  // ==========================================================================
  // Multiply
  // ==========================================================================
  prod_t [BEATS-1:0] prod_q;
  prod_t             product;

  assign product = prod_t'(value) * prod_t'({1'b0, factor});

  always_ff @(posedge clk) begin
    for (int b = 0; b < BEATS; b++) begin
      if (load && (32'(beat) == b)) prod_q[b] <= product;
    end
  end

  // ==========================================================================
  // Shift, round and range
  // ==========================================================================
  shift_t bias;

  assign bias = (round && (right != '0)) ? (shift_t'(1) <<< (right - 1'b1)) : '0;

  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      shift_t wide;
      shift_t shifted;
      wide = shift_t'(prod_q[b]);
      if (right != '0) shifted = (wide + bias) >>> right;
      else shifted = wide <<< left;
      level[b] = sat16(40'(shifted));
      over[b]  = over16(40'(shifted));
    end
  end

endmodule
