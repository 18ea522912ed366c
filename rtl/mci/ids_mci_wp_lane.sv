// ============================================================================
// ids_mci_wp_lane.sv : weighted sample prediction of one lane
// ============================================================================

module ids_mci_wp_lane
  import ids_mci_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // W0: samples and weights
    input logic       in_valid,
    input logic       combine,
    input wgt_t       wgt,
    input logic [7:0] first,
    input logic [7:0] pix,

    // W1: clipped prediction sample
    output logic       out_valid,
    output logic [7:0] result
);

  typedef logic signed [8:0] offset_t;

  // ==========================================================================
  // Products and rounding term
  // ==========================================================================
  // Single-list prediction weights the current list with w0. Bi-prediction
  // weights the stored first list with w0 and the current one with w1, and
  // shifts one place further. Default and implicit weighting arrive as weights.
  logic    [3:0] shift_next;
  wsum_t         product_a;
  wsum_t         product_b;
  wsum_t         rounding;
  offset_t       offset_next;

  assign shift_next = 4'(wgt.log_wd) + 4'(combine);
  assign product_a  = wsum_t'($signed({1'b0, combine ? first : pix})) * wsum_t'(wgt.w0);
  assign product_b  = combine ? wsum_t'($signed({1'b0, pix})) * wsum_t'(wgt.w1) : '0;
  assign rounding   = (shift_next != 4'd0) ? wsum_t'(1) <<< (shift_next - 4'd1) : '0;

  always_comb begin
    if (combine) offset_next = (offset_t'(wgt.o0) + offset_t'(wgt.o1) + 9'sd1) >>> 1;
    else offset_next = offset_t'(wgt.o0);
  end

  // ==========================================================================
  // W1 registers
  // ==========================================================================
  wsum_t         sum;
  logic    [3:0] shift;
  offset_t       offset;

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum    <= product_a + product_b + rounding;
      shift  <= shift_next;
      offset <= offset_next;
    end
  end

  // ==========================================================================
  // Shift, offset and clip
  // ==========================================================================
  wsum_t value;

  assign value = (sum >>> shift) + wsum_t'(offset);

  always_comb begin
    if (value < 0) result = 8'd0;
    else if (value > 255) result = 8'd255;
    else result = 8'(value);
  end

endmodule
