// ============================================================================
// ids_mci_wp_lane_chk.sv : weighted prediction rounding stays in range
// ============================================================================

module ids_mci_wp_lane_chk
  import ids_mci_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic        combine,
    input wgt_t        wgt,
    input logic  [7:0] first,
    input logic  [7:0] pix,
    input logic        out_valid,
    input wsum_t       sum
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam longint SUM_MIN = -(longint'(1) <<< (WSUM_W - 1));
  localparam longint SUM_MAX = (longint'(1) <<< (WSUM_W - 1)) - 1;

  // ==========================================================================
  // Sum at full precision, ITU-T H.264 clause 8.4.2.3
  // ==========================================================================
  longint exact_next;
  longint exact;

  always_comb begin
    int unsigned log_wd;
    log_wd = int'(wgt.log_wd);
    if (combine) begin
      exact_next = longint'(first) * longint'(wgt.w0) + longint'(pix) * longint'(wgt.w1) +
          (longint'(1) <<< log_wd);
    end else begin
      exact_next = longint'(pix) * longint'(wgt.w0) + ((log_wd >= 1) ? (longint'(1) <<< (log_wd - 1)) : 0);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) exact <= exact_next;
  end

  a_weighted_sum_range :
  assert property (out_valid |-> exact >= SUM_MIN && exact <= SUM_MAX);

  a_weighted_sum_exact :
  assert property (out_valid |-> longint'(sum) == exact);

endmodule

bind ids_mci_wp_lane ids_mci_wp_lane_chk u_ids_mci_wp_lane_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .combine  (combine),
    .wgt      (wgt),
    .first    (first),
    .pix      (pix),
    .out_valid(out_valid),
    .sum      (sum)
);
