// ============================================================================
// ids_itq_scale_lane_chk.sv : scaled level range is flagged
// ============================================================================

module ids_itq_scale_lane_chk
  import ids_itq_pkg::*;
#(
    parameter int unsigned BEATS = 1
) (
    input logic                           clk,
    input logic [  BEATS-1:0][PROD_W-1:0] prod,
    input logic [SHIFT_W-1:0]             left,
    input logic [SHIFT_W-1:0]             right,
    input logic                           round,
    input logic [  BEATS-1:0]             over
);

  function automatic bit outside(input longint value);
    return (value > 32767) || (value < -32768);
  endfunction

  // Scaled level of each held product, from the scaling formulas
  logic [BEATS-1:0] level_over;

  always_comb begin
    longint value;
    for (int b = 0; b < BEATS; b++) begin
      value = longint'($signed(prod[b]));
      if (right != '0) begin
        if (round) value = value + (longint'(1) <<< (right - 1));
        value = value >>> right;
      end else begin
        value = value <<< left;
      end
      level_over[b] = outside(value);
    end
  end

  a_level_flagged :
  assert property (@(posedge clk) (level_over & ~over) == '0);

endmodule

bind ids_itq_scale_lane ids_itq_scale_lane_chk #(
    .BEATS(BEATS)
) u_ids_itq_scale_lane_chk (
    .clk  (clk),
    .prod (prod_q),
    .left (left),
    .right(right),
    .round(round),
    .over (over)
);
