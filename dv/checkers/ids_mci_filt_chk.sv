// ============================================================================
// ids_mci_filt_chk.sv : lane placement and six-tap intermediate ranges
// ============================================================================

module ids_mci_filt_chk
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned LANES = mci_pixels(SMALL)
) (
    input logic  clk,
    input logic  rst_n,
    input logic  step_valid,
    input step_t step
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Six-tap sums of 8-bit samples, and the centre sum over six of them
  localparam int TAP1_MIN = -2550;
  localparam int TAP1_MAX = 10710;
  localparam int TAP2_MIN = -214200;
  localparam int TAP2_MAX = 475320;

  // ==========================================================================
  // Lane placement
  // ==========================================================================
  // Lanes read fixed columns of the window from the first column of their
  // chunk, so a step must not name a chunk past the window, and only the
  // large build splits its lanes over two window rows.
  a_chunk_in_window :
  assert property (step_valid |-> 32'(step.chunk) * LANES < HALF_COLS);

  a_split_large_only :
  assert property (step_valid && step.group_valid[1] |-> LANES == 16);

  // ==========================================================================
  // Datapath ranges, ITU-T H.264 clause 8.4.2.2.1
  // ==========================================================================
  // The lane registers are reached through the parent's lane instances
  for (genvar i = 0; i < LANES; i++) begin : g_lane_chk
    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (g_lane[i].u_lane.v1_valid && g_lane[i].u_lane.v1_lane) begin
          a_h1_range :
          assert (int'(g_lane[i].u_lane.v1_h1) >= TAP1_MIN
                  && int'(g_lane[i].u_lane.v1_h1) <= TAP1_MAX);
          a_m1_range :
          assert (int'(g_lane[i].u_lane.v1_m1) >= TAP1_MIN
                  && int'(g_lane[i].u_lane.v1_m1) <= TAP1_MAX);
          a_b1_range :
          assert (int'(g_lane[i].u_lane.v1_b1) >= TAP1_MIN
                  && int'(g_lane[i].u_lane.v1_b1) <= TAP1_MAX);
          a_s1_range :
          assert (int'(g_lane[i].u_lane.v1_s1) >= TAP1_MIN
                  && int'(g_lane[i].u_lane.v1_s1) <= TAP1_MAX);
        end
        // The centre sample keeps its unclipped intermediate at full range
        if (g_lane[i].u_lane.v2_valid && g_lane[i].u_lane.v2_lane) begin
          a_j1_range :
          assert (int'(g_lane[i].u_lane.v2_j1) >= TAP2_MIN
                  && int'(g_lane[i].u_lane.v2_j1) <= TAP2_MAX);
        end
      end
    end
  end

endmodule

bind ids_mci_filt ids_mci_filt_chk #(
    .SMALL(SMALL)
) u_ids_mci_filt_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .step_valid(step_valid),
    .step      (step)
);
