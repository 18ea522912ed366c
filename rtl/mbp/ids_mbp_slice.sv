// ============================================================================
// ids_mbp_slice.sv : slice table bank copies and bank release
// ============================================================================

module ids_mbp_slice
  import ids_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
           ids_slice_if.mbp                              slice,
    input  logic                                         release_valid,
    input  logic                                         release_bank,
    output logic            [1:0][1:0][15:0][SLOT_W-1:0] entry_slot,     // [bank][list][idx]
    output logic                                         hint_valid,
    output slice_hdr_t                                   hint_hdr
);

  // ==========================================================================
  // List entries
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_slot <= '0;
    end else if (slice.tab_valid) begin
      entry_slot[slice.tab_bank][slice.tab_list][slice.tab_idx] <= slice.tab_entry.slot;
    end
  end

  // ==========================================================================
  // Release and header hint
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice.mbp_release      <= 1'b0;
      slice.mbp_release_bank <= 1'b0;
      hint_valid             <= 1'b0;
      hint_hdr               <= '0;
    end else begin
      slice.mbp_release <= release_valid;
      if (release_valid) slice.mbp_release_bank <= release_bank;
      hint_valid <= slice.hdr_valid;
      if (slice.hdr_valid) hint_hdr <= slice.hdr;
    end
  end

endmodule
