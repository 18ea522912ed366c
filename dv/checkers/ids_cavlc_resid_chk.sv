// ============================================================================
// ids_cavlc_resid_chk.sv : CAVLC residual parse and placement invariants
// ============================================================================

module ids_cavlc_resid_chk
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Parse stage
    input logic       parsed,
    input logic       take,
    input logic       want,
    input logic [5:0] len,
    input logic [6:0] avail,
    input logic       stall,
    input logic [1:0] state,
    input logic [3:0] idx,
    input logic [4:0] tc,
    input logic [4:0] max_coeff,
    input logic [3:0] zeros_left,

    // Placement
    input logic         wr_valid,
    input chunk_t       wr_data,
    input logic   [4:0] place_tc
);

  localparam logic [1:0] P_LEVEL = 2'd1;
  localparam logic [1:0] P_RUN = 2'd3;

  // ==========================================================================
  // Parse stage
  // ==========================================================================
  a_take_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> want && len != '0 && 7'(len) <= avail);

  a_no_take_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall |-> !take);

  a_level_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == P_LEVEL |-> 5'(idx) < tc && tc <= max_coeff);

  // A run is read only with zeros left and a level ahead of it
  a_run_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == P_RUN |-> zeros_left != '0 && 5'(idx) + 5'd1 < tc);

  a_parsed_state :
  assert property (@(posedge clk) disable iff (!rst_n) parsed == (state == 2'd0));

  // ==========================================================================
  // Placement: every level lands on its own position and is never zero
  // ==========================================================================
  logic [4:0] nonzero;

  always_comb begin
    nonzero = '0;
    for (int p = 0; p < 16; p++) nonzero = nonzero + 5'(wr_data[p] != '0);
  end

  a_levels_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid |-> nonzero == place_tc && place_tc != '0);

endmodule

bind ids_cavlc_resid ids_cavlc_resid_chk u_ids_cavlc_resid_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .parsed    (parsed),
    .take      (take),
    .want      (want),
    .len       (len),
    .avail     (avail),
    .stall     (stall),
    .state     (state_q),
    .idx       (idx_q),
    .tc        (tc_q),
    .max_coeff (max_q),
    .zeros_left(zeros_left_q),
    .wr_valid  (wr_valid),
    .wr_data   (wr_data),
    .place_tc  (u_place.place_tc_q)
);
