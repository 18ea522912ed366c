// ============================================================================
// ids_mbp_out_formal.sv : ids_mbp_out slice marker proof harness
// ============================================================================

module ids_mbp_out_formal
  import ids_pkg::*;
  import ids_mbp_pkg::*;
(
    input logic clk,
    input logic reset_request,

    input logic res_valid,
    input res_t res,
    input logic marker_valid,
    input logic marker_bank,
    input logic marker_last,
    input logic pick,

    input logic itq_ready,
    input logic ipr_ready,
    input logic dbf_ready,
    input logic ref_ready,
    input logic mci_ready
);

  // ==========================================================================
  // Reset in the first cycle and at any later time
  // ==========================================================================
  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // ==========================================================================
  // Device under proof
  // ==========================================================================
  logic res_ready;
  logic marker_busy;

  ids_mbinfo_if itq_info ();
  ids_mbinfo_if ipr_info ();
  ids_dbfinfo_if dbf_info ();
  ids_mvpart_if ref_part ();
  ids_mvpart_if mci_part ();

  assign itq_info.ready = itq_ready;
  assign ipr_info.ready = ipr_ready;
  assign dbf_info.ready = dbf_ready;
  assign ref_part.ready = ref_ready;
  assign mci_part.ready = mci_ready;

  ids_mbp_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .res_valid   (res_valid),
      .res_ready   (res_ready),
      .res         (res),
      .marker_valid(marker_valid),
      .marker_bank (marker_bank),
      .marker_last (marker_last),
      .marker_busy (marker_busy),
      .itq_info    (itq_info),
      .ipr_info    (ipr_info),
      .dbf_info    (dbf_info),
      .ref_part    (ref_part),
      .mci_part    (mci_part)
  );

  // ==========================================================================
  // Results in, macroblock ends and markers out on the ids_mci stream
  // ==========================================================================
  logic       res_take;
  logic       out_fire;
  logic       out_marker;
  logic       out_mb_end;
  logic [7:0] results_open;
  logic [7:0] markers_open;

  assign res_take   = res_valid && res_ready && res.inter;
  assign out_fire   = mci_part.valid && mci_part.ready;
  assign out_marker = out_fire && mci_part.part.pred == 2'b00 && !mci_part.part.conceal;
  assign out_mb_end = out_fire && !out_marker && mci_part.part.mb_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      results_open <= '0;
      markers_open <= '0;
    end else begin
      results_open <= results_open + 8'(res_take) - 8'(out_mb_end);
      markers_open <= markers_open + 8'(marker_valid) - 8'(out_marker);
    end
  end

  // ==========================================================================
  // One watched marker, followed to the ids_mci stream
  // ==========================================================================
  logic       watching;
  logic       delivered;
  logic [7:0] ahead;
  logic [7:0] results_ahead;
  logic       watch_bank;
  logic       watch_last;
  logic       watch_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching  <= 1'b0;
      delivered <= 1'b0;
    end else if (!watching && !delivered && pick && marker_valid) begin
      watching      <= 1'b1;
      ahead         <= markers_open - 8'(out_marker);
      results_ahead <= results_open - 8'(out_mb_end);
      watch_bank    <= marker_bank;
      watch_last    <= marker_last;
    end else if (watching) begin
      if (out_marker) begin
        if (ahead == '0) begin
          watching  <= 1'b0;
          delivered <= 1'b1;
        end
        ahead <= ahead - 8'd1;
      end
      if (out_mb_end) results_ahead <= results_ahead - 8'd1;
    end
  end

  assign watch_turn = watching && out_marker && ahead == '0;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // ids_mbp_ctl sends a marker only once the engine holds no result and the
  // previous marker has left. Every partition of an inter result predicts
  // from a list or is concealed.
  logic parts_predict;

  always_comb begin
    parts_predict = 1'b1;
    for (int q = 0; q < 4; q++) begin
      if (!res.pred[0][q] && !res.pred[1][q] && !res.grey && res.info.mb_class != MBC_CONCEAL) begin
        parts_predict = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      e_marker_drained : assume (!marker_valid || (!marker_busy && !res_valid));
      e_parts_predict : assume (!(res_valid && res.inter) || parts_predict);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_marker_sent : assert (!out_marker || markers_open != '0);
      p_results_sent : assert (!out_mb_end || results_open != '0);
      p_marker_after : assert (!watch_turn || results_ahead == '0);
      p_marker_before : assert (!(watching && out_mb_end) || results_ahead != '0);
      p_marker_fields :
      assert (!watch_turn || (mci_part.part.bank == watch_bank
                              && mci_part.part.pic_last == watch_last
                              && mci_part.part.mb_last));
      p_watch_kept : assert (!watching || (ahead < markers_open && results_ahead <= results_open));
    end
  end

endmodule
