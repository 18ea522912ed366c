// ============================================================================
// ids_mbp_chk.sv : ids_mbp handshake, order and range assertions
// ============================================================================

module ids_mbp_chk
  import ids_pkg::*;
#(
    parameter int unsigned NREC = 4
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       pic_start,
    input logic                                                       active,
    input logic                  [      MB_X_W:0]                     width_mbs,
    input logic                  [      MB_Y_W:0]                     height_mbs,
    input logic                                                       syn_valid,
    input logic                                                       nb_req_valid,
    input logic                                                       nb_req_ready,
    input logic                                                       nb_rsp_valid,
    input logic                                                       itq_valid,
    input logic                                                       itq_ready,
    input mb_info_t                                                   itq_info,
    input logic                                                       ipr_valid,
    input logic                                                       ipr_ready,
    input mb_info_t                                                   ipr_info,
    input logic                                                       dbf_valid,
    input logic                                                       dbf_ready,
    input dbf_info_t                                                  dbf_info,
    input logic                                                       ref_valid,
    input logic                                                       ref_ready,
    input mv_part_t                                                   ref_part,
    input logic                                                       mci_valid,
    input logic                                                       mci_ready,
    input mv_part_t                                                   mci_part,
    input logic                                                       colr_req_valid,
    input logic                                                       colr_req_ready,
    input logic                                                       colr_rsp_valid,
    input logic                                                       colr_rsp_last,
    input logic                                                       colr_done,
    input logic                  [$clog2(NREC):0]                     colr_count,
    input logic                  [      NREC-1:0][          1:0][3:0] colr_beats,
    input logic                                                       colr_need,
    input logic                                                       colr_need_pair,
    input logic                  [ MB_ADDR_W-1:0]                     colr_need_addr,
    input logic                  [    SLOT_W-1:0]                     colr_need_slot,
    input logic                                                       colr_rec_valid,
    input ids_mbp_pkg::col_rec_t [           1:0]                     colr_rec,
    input logic                  [           1:0]                     colr_st_valid,
    input logic                  [           1:0][MB_ADDR_W-1:0]      colr_st_addr,
    input logic                  [           1:0][   SLOT_W-1:0]      colr_st_slot,
    input logic                  [   MB_ADDR_W:0]                     concealed_mbs,
    input logic                                                       marker_valid,
    input logic                                                       marker_busy
);

  logic [MB_ADDR_W:0] pic_mbs;

  always_ff @(posedge clk) begin
    if (!rst_n) pic_mbs <= '0;
    else if (pic_start) pic_mbs <= (MB_ADDR_W + 1)'(width_mbs * height_mbs);
  end

  // ==========================================================================
  // Slice end markers
  // ==========================================================================
  a_marker_single :
  assert property (@(posedge clk) disable iff (!rst_n) marker_valid |-> !marker_busy);

  // ==========================================================================
  // Output handshakes
  // ==========================================================================
  a_itq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    itq_valid && !itq_ready |=> itq_valid && $stable(
      itq_info
  ));

  a_ipr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ipr_valid && !ipr_ready |=> ipr_valid && $stable(
      ipr_info
  ));

  a_dbf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dbf_valid && !dbf_ready |=> dbf_valid && $stable(
      dbf_info
  ));

  a_ref_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_valid && !ref_ready |=> ref_valid && $stable(
      ref_part
  ));

  a_mci_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mci_valid && !mci_ready |=> mci_valid && $stable(
      mci_part
  ));

  // ==========================================================================
  // Every macroblock retires exactly once, in decode order
  // ==========================================================================
  logic [MB_ADDR_W:0] itq_next;
  logic [MB_ADDR_W:0] ipr_next;
  logic [MB_ADDR_W:0] dbf_next;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      itq_next <= '0;
      ipr_next <= '0;
      dbf_next <= '0;
    end else begin
      if (itq_valid && itq_ready) itq_next <= itq_next + 1'b1;
      if (ipr_valid && ipr_ready) ipr_next <= ipr_next + 1'b1;
      if (dbf_valid && dbf_ready) dbf_next <= dbf_next + 1'b1;
    end
  end

  a_itq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    itq_valid |-> ((MB_ADDR_W + 1)'(itq_info.mb_addr) == itq_next) &&
      (itq_next < pic_mbs) && (itq_info.last == (itq_next + 1'b1 == pic_mbs)));

  a_ipr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ipr_valid |-> ((MB_ADDR_W + 1)'(ipr_info.mb_addr) == ipr_next) &&
      (ipr_info.last == (ipr_next + 1'b1 == pic_mbs)));

  a_dbf_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dbf_valid |-> ((MB_ADDR_W + 1)'(dbf_info.mb_addr) == dbf_next) &&
      (dbf_info.last == (dbf_next + 1'b1 == pic_mbs)));

  // ==========================================================================
  // Ranges
  // ==========================================================================
  a_qp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    itq_valid |-> (itq_info.qp_y <= 6'd51) && (itq_info.qp_cb <= 6'd39) &&
      (itq_info.qp_cr <= 6'd39));

  a_intra_mode_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    itq_valid && itq_info.intra |-> itq_info.intra_mode[0] <= 4'd8);

  // Marker records (no prediction, no concealment) carry no shape
  a_part_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_valid && ((ref_part.pred != 2'b00) || ref_part.conceal) |-> (ref_part.w4 inside {3'd1, 3'd2, 3'd4}) && (ref_part.h4 inside {3'd1, 3'd2, 3'd4}) &&
      (3'(ref_part.x4) + ref_part.w4 <= 3'd4) && (3'(ref_part.y4) + ref_part.h4 <= 3'd4));

  a_part_last :
  assert property (@(posedge clk) disable iff (!rst_n) ref_valid && ref_part.pic_last |-> ref_part.mb_last);

  a_concealed_range :
  assert property (@(posedge clk) disable iff (!rst_n) concealed_mbs <= pic_mbs);

  // ==========================================================================
  // Neighbour context service
  // ==========================================================================
  // A request waits behind any offered syntax record and is answered two
  // cycles after it was taken.
  a_nb_order :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> !nb_req_ready);

  a_nb_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    nb_req_valid && nb_req_ready |-> ##2 nb_rsp_valid);

  a_nb_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) nb_rsp_valid |-> $past(
      nb_req_valid && nb_req_ready, 2
  ));

  // ==========================================================================
  // Co-located prefetch ring
  // ==========================================================================
  a_colr_count :
  assert property (@(posedge clk) disable iff (!rst_n) colr_count <= ($clog2(NREC) + 1)'(NREC));

  for (genvar i = 0; i < NREC; i++) begin : g_beats
    a_colr_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
      5'(colr_beats[i][0]) + 5'(colr_beats[i][1]) <= 5'd8);
  end

  // An MBAFF request names the top macroblock of the co-located pair.
  a_colr_pair_top :
  assert property (@(posedge clk) disable iff (!rst_n)
    colr_need && colr_need_pair |-> !colr_need_addr[0]);

  // A needed record arrives within a bound: a refetch of the ring takes a
  // few hundred cycles even with slow memory, and a hang waits forever.
  localparam int unsigned COLR_WAIT_MAX = 16384;
  localparam int unsigned COLR_WAIT_W = $clog2(COLR_WAIT_MAX + 1);

  logic [COLR_WAIT_W-1:0] colr_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !colr_need || colr_rec_valid) colr_wait <= '0;
    else if (colr_wait != COLR_WAIT_W'(COLR_WAIT_MAX)) colr_wait <= colr_wait + 1'b1;
  end

  a_colr_progress :
  assert property (@(posedge clk) disable iff (!rst_n) colr_wait != COLR_WAIT_W'(COLR_WAIT_MAX));

  // Records once delivered stay staged while the same request is held, so
  // the bottom macroblock of a pair never waits for a refetch. The second
  // record matters in MBAFF frames only.
  logic                                  colr_prev_need;
  logic                                  colr_prev_valid;
  logic                                  colr_prev_pair;
  logic                  [MB_ADDR_W-1:0] colr_prev_addr;
  logic                  [   SLOT_W-1:0] colr_prev_slot;
  ids_mbp_pkg::col_rec_t [          1:0] colr_prev_rec;
  logic                                  colr_same_need;

  always_ff @(posedge clk) begin
    if (!rst_n) colr_prev_need <= 1'b0;
    else colr_prev_need <= colr_need;
  end

  always_ff @(posedge clk) begin
    colr_prev_valid <= colr_rec_valid;
    colr_prev_pair  <= colr_need_pair;
    colr_prev_addr  <= colr_need_addr;
    colr_prev_slot  <= colr_need_slot;
    colr_prev_rec   <= colr_rec;
  end

  assign colr_same_need = colr_prev_need && colr_prev_valid && colr_need &&
      (colr_need_addr == colr_prev_addr) && (colr_need_slot == colr_prev_slot) &&
      (colr_need_pair == colr_prev_pair);

  a_colr_rec_held :
  assert property (@(posedge clk) disable iff (!rst_n || pic_start)
    colr_same_need |-> colr_rec_valid && (colr_rec[0] == colr_prev_rec[0]) &&
    (!colr_need_pair || (colr_rec[1] == colr_prev_rec[1])));

  // While a pair is needed the two staging registers never hold the same
  // record, which would leave no register for the other record of the pair.
  a_colr_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n)
    colr_need && colr_need_pair |-> !(colr_st_valid == 2'b11 && colr_st_addr[0] == colr_st_addr[1] &&
      colr_st_slot[0] == colr_st_slot[1]));

  // ==========================================================================
  // Co-located reads of a picture
  // ==========================================================================
  // The reads of a picture run from its start to its done event. Every one
  // is answered in full by then, so none reaches the next picture.
  localparam int unsigned COLR_OPEN_W = $clog2(2 * NREC + 1);

  logic                   colr_open;
  logic [COLR_OPEN_W-1:0] colr_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      colr_open        <= 1'b0;
      colr_outstanding <= '0;
    end else begin
      if (pic_start) colr_open <= 1'b1;
      else if (colr_done) colr_open <= 1'b0;
      colr_outstanding <= colr_outstanding + COLR_OPEN_W'(colr_req_valid && colr_req_ready) -
          COLR_OPEN_W'(colr_rsp_valid && colr_rsp_last);
    end
  end

  a_colr_req_in_picture :
  assert property (@(posedge clk) disable iff (!rst_n) colr_req_valid |-> active && colr_open);

  a_colr_rsp_in_picture :
  assert property (@(posedge clk) disable iff (!rst_n) colr_rsp_valid |-> colr_open);

  a_colr_done_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    colr_done |-> colr_open && (colr_outstanding == '0) && !colr_req_valid);

  a_colr_start_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    pic_start |-> (colr_outstanding == '0) && !colr_req_valid);

endmodule
