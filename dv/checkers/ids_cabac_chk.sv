// ============================================================================
// ids_cabac_chk.sv : CABAC decoder port and sequencing assertions
// ============================================================================

module ids_cabac_chk
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pic_start,

    // Bit window
    input logic                 bits_start,
    input logic [MB_ADDR_W-1:0] bits_first_mb,
    input logic                 bits_valid,
    input logic                 bits_advance,
    input logic [          5:0] bits_advance_len,
    input logic                 bits_done,
    input logic                 bits_pic_end,

    // Syntax records
    input logic                     syn_valid,
    input logic                     syn_ready,
    input syn_kind_e                syn_kind,
    input mb_syntax_t               syn_mb,
    input slice_hdr_t               syn_hdr,
    input err_vec_t                 syn_err,
    input logic       [MB_ADDR_W:0] syn_next_mb,

    // Neighbour context
    input logic                 nb_req_valid,
    input logic                 nb_req_ready,
    input logic [MB_ADDR_W-1:0] nb_req_mb_addr,
    input logic                 nb_req_field,
    input logic                 nb_rsp_valid,

    // Residual buffer
    input logic                      coef_wr_valid,
    input logic                      coef_wr_ready,
    input logic        [CHUNK_W-1:0] coef_wr_chunk,
    input chunk_t                    coef_wr_data,
    input logic                      coef_commit,
    input chunk_mask_t               coef_commit_mask,
    input logic                      coef_discard,
    input logic                      discard_req,
    input logic                      coef_idle,

    // Sequencers and engine
    input logic mb_request,
    input logic res_request,
    input logic eng_fire,
    input logic init_busy
);

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic        in_slice_q;
  logic        nb_wait_q;
  logic        started_q;
  chunk_mask_t written_q;
  logic        committed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_slice_q  <= 1'b0;
      nb_wait_q   <= 1'b0;
      started_q   <= 1'b0;
      written_q   <= '0;
      committed_q <= 1'b0;
    end else begin
      if (bits_start) in_slice_q <= 1'b1;
      if (bits_done) in_slice_q <= 1'b0;
      if (nb_req_valid && nb_req_ready) nb_wait_q <= 1'b1;
      if (nb_rsp_valid) nb_wait_q <= 1'b0;
      if (syn_valid && syn_ready && (syn_kind == SYN_SLICE_START)) started_q <= 1'b1;
      if (bits_done) started_q <= 1'b0;
      if (coef_commit || coef_discard) written_q <= '0;
      else if (coef_wr_valid && coef_wr_ready) written_q[coef_wr_chunk] <= 1'b1;
      if (syn_valid && syn_ready && (syn_kind == SYN_MB) && syn_mb.resid) committed_q <= 1'b0;
      else if (coef_commit) committed_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Bit window
  // ==========================================================================
  a_advance_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bits_advance |-> bits_valid && in_slice_q);

  a_advance_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_advance |-> (bits_advance_len != '0) && (bits_advance_len <= 6'd32));

  a_done_in_slice :
  assert property (@(posedge clk) disable iff (!rst_n) bits_done |-> in_slice_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bits_done |=> !bits_done);

  a_done_after_start_record :
  assert property (@(posedge clk) disable iff (!rst_n) bits_done |-> started_q);

  // ==========================================================================
  // Syntax records
  // ==========================================================================
  a_syn_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && !syn_ready |=> syn_valid && $stable(
      syn_kind
  ) && $stable(
      syn_mb
  ) && $stable(
      syn_hdr
  ) && $stable(
      syn_err
  ) && $stable(
      syn_next_mb
  ));

  a_mb_inside_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && (syn_kind == SYN_MB) |-> started_q && in_slice_q);

  a_slice_end_has_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && (syn_kind == SYN_SLICE_END) |-> (syn_err != '0));

  a_pic_end_outside_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && (syn_kind == SYN_PIC_END) |-> !in_slice_q);

  a_pic_end_request :
  assert property (@(posedge clk) disable iff (!rst_n) bits_pic_end |-> !in_slice_q);

  // A record says resid exactly when a slot was committed for it
  a_resid_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && (syn_kind == SYN_MB) && syn_mb.resid |-> committed_q || coef_commit);

  a_no_resid_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && (syn_kind == SYN_MB) && !syn_mb.resid |-> !committed_q && !coef_commit);

  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) coef_commit |-> !committed_q);

  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_commit || coef_discard |-> !coef_wr_valid);

  // No block left in the level buffers at a discard
  a_discard_idle :
  assert property (@(posedge clk) disable iff (!rst_n) discard_req |-> coef_idle);

  // ==========================================================================
  // Neighbour context
  // ==========================================================================
  a_nb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      nb_req_valid && !nb_req_ready |=> nb_req_valid && $stable(
      nb_req_mb_addr
  ) && $stable(
      nb_req_field
  ));

  a_nb_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) nb_wait_q |-> !nb_req_valid);

  a_nb_in_slice :
  assert property (@(posedge clk) disable iff (!rst_n) nb_req_valid |-> started_q);

  // ==========================================================================
  // Residual buffer
  // ==========================================================================
  a_coef_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid && !coef_wr_ready |=> coef_wr_valid && $stable(
      coef_wr_chunk
  ) && $stable(
      coef_wr_data
  ));

  a_coef_chunk_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid |-> 32'(coef_wr_chunk) < NUM_CHUNKS);

  a_coef_chunk_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid && coef_wr_ready |-> !written_q[coef_wr_chunk]);

  a_commit_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_commit |-> (coef_commit_mask == written_q) && (written_q != '0) && !coef_wr_valid);

  a_commit_or_discard :
  assert property (@(posedge clk) disable iff (!rst_n) !(coef_commit && coef_discard));

  a_discard_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n) coef_discard |-> (written_q != '0));

  // ==========================================================================
  // Sequencers
  // ==========================================================================
  a_one_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n) !(mb_request && res_request));

  a_fire_in_slice :
  assert property (@(posedge clk) disable iff (!rst_n) eng_fire |-> in_slice_q && !init_busy);

  // ==========================================================================
  // Macroblock order and dropped slices
  // ==========================================================================
  logic [MB_ADDR_W:0] pic_next_q;
  logic               dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) pic_next_q <= '0;
    else if (syn_valid && syn_ready && (syn_kind == SYN_MB))
      pic_next_q <= (MB_ADDR_W + 1)'(syn_mb.mb_addr) + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) dropped_q <= 1'b0;
    else if (bits_start) dropped_q <= {1'b0, bits_first_mb} < pic_next_q;
  end

  a_mb_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && (syn_kind == SYN_MB) |-> (MB_ADDR_W + 1)'(syn_mb.mb_addr) >= pic_next_q);

  // A slice that starts behind the last decoded macroblock sends its start
  // record only
  a_dropped_not_parsed :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_slice_q && dropped_q |-> !bits_advance && !coef_wr_valid && !coef_commit &&
      !(syn_valid && (syn_kind != SYN_SLICE_START)));

endmodule
