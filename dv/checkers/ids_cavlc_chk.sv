// ============================================================================
// ids_cavlc_chk.sv : ids_cavlc handshakes and macroblock retirement order
// ============================================================================

module ids_cavlc_chk
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bit window
    input logic       bits_start,
    input slice_hdr_t bits_hdr,
    input logic       bits_valid,
    input logic       bits_advance,
    input logic       bits_done,

    // Window claims of the three parsers
    input logic sl_want,
    input logic mb_want,
    input logic rs_want,

    // Syntax records
    input logic                     syn_valid,
    input logic                     syn_ready,
    input syn_kind_e                syn_kind,
    input mb_syntax_t               syn_mb,
    input err_vec_t                 syn_err,
    input logic       [MB_ADDR_W:0] syn_next_mb,

    // Neighbour requests
    input logic                 nb_req_valid,
    input logic                 nb_req_ready,
    input logic [MB_ADDR_W-1:0] nb_req_mb_addr,
    input logic                 nb_req_field,

    // Residual buffer writes
    input logic                 wr_valid,
    input logic                 wr_ready,
    input logic   [CHUNK_W-1:0] wr_chunk,
    input chunk_t               wr_data,
    input logic                 commit,
    input logic                 discard,

    // Macroblock record taken by the slice loop
    input logic mb_retire
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_syn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   syn_valid && !syn_ready |=> syn_valid && $stable(
      {syn_kind, syn_mb, syn_err, syn_next_mb}
  ));

  a_nb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   nb_req_valid && !nb_req_ready |=> nb_req_valid && $stable(
      {nb_req_mb_addr, nb_req_field}
  ));

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid && !wr_ready |=> wr_valid && $stable(
      {wr_chunk, wr_data}
  ));

  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (commit || discard) |-> !wr_valid);

  a_commit_or_discard :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && discard));

  a_advance_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bits_advance |-> bits_valid);

  a_claim_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({sl_want, mb_want, rs_want}));

  // ==========================================================================
  // ids_mbp answers a neighbour request from the records it has seen, so no
  // request is presented while a taken record is still held back
  // ==========================================================================
  logic held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) held_q <= 1'b0;
    else if (mb_retire) held_q <= 1'b1;
    else if (syn_valid) held_q <= 1'b0;
  end

  a_nb_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) nb_req_valid |-> !held_q || syn_valid);

  // ==========================================================================
  // Slice framing and macroblock order
  // ==========================================================================
  logic               in_slice_q;
  logic [MB_ADDR_W:0] next_addr_q;
  logic [MB_ADDR_W:0] start_addr_q;
  logic               slot_q;  // a commit not yet claimed by a record
  logic               pair_field_q;
  logic               mbaff_q;
  logic               syn_fire;

  assign syn_fire = syn_valid && syn_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_slice_q <= 1'b0;
      slot_q     <= 1'b0;
    end else begin
      if (bits_start) begin
        a_start_idle : assert (!in_slice_q);
        in_slice_q   <= 1'b1;
        start_addr_q <= (MB_ADDR_W + 1)'(bits_hdr.first_mb);
        mbaff_q      <= bits_hdr.mbaff_frame;
      end
      if (bits_done) begin
        a_done_in_slice : assert (in_slice_q);
        in_slice_q <= 1'b0;
      end
      if (bits_advance) begin
        a_advance_in_slice : assert (in_slice_q);
      end

      // A record claims the slot committed with it, ahead of the record
      if (commit && !(syn_fire && syn_kind == SYN_MB)) begin
        a_one_slot : assert (!slot_q);
        slot_q <= 1'b1;
      end

      // The last record of a slice may still wait at the output when the
      // next slice starts, so the order restarts at the SLICE_START record.
      if (syn_fire && syn_kind == SYN_SLICE_START) next_addr_q <= start_addr_q;

      if (syn_fire && syn_kind == SYN_MB) begin
        // Every macroblock retires once, in decode order
        a_mb_order : assert ((MB_ADDR_W + 1)'(syn_mb.mb_addr) == next_addr_q);
        a_mb_resid : assert (syn_mb.resid == slot_q);
        next_addr_q <= next_addr_q + 1'b1;
        slot_q      <= commit;
        if (mbaff_q && syn_mb.mb_addr[0]) begin
          a_pair_field : assert (syn_mb.field == pair_field_q);
        end
        pair_field_q <= syn_mb.field;
      end

      if (syn_fire && syn_kind == SYN_SLICE_END) begin
        a_end_next : assert (syn_next_mb == next_addr_q);
        a_end_err : assert (syn_err != '0);
      end
    end
  end

endmodule

bind ids_cavlc ids_cavlc_chk u_ids_cavlc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bits_start    (bits.start),
    .bits_hdr      (bits.hdr),
    .bits_valid    (bits.valid),
    .bits_advance  (bits.advance),
    .sl_want       (sl_want),
    .mb_want       (mb_want),
    .rs_want       (rs_want),
    .bits_done     (bits.done),
    .syn_valid     (syn.valid),
    .syn_ready     (syn.ready),
    .syn_kind      (syn.kind),
    .syn_mb        (syn.mb),
    .syn_err       (syn.err),
    .syn_next_mb   (syn.next_mb),
    .nb_req_valid  (nb.req_valid),
    .nb_req_ready  (nb.req_ready),
    .nb_req_mb_addr(nb.req_mb_addr),
    .nb_req_field  (nb.req_field),
    .wr_valid      (coef.wr_valid),
    .wr_ready      (coef.wr_ready),
    .wr_chunk      (coef.wr_chunk),
    .wr_data       (coef.wr_data),
    .commit        (coef.commit),
    .discard       (coef.discard),
    .mb_retire     (u_slice.mb_retire)
);
