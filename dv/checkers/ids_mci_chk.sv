// ============================================================================
// ids_mci_chk.sv : weight ranges, block order and banks
// ============================================================================

module ids_mci_chk
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                       part_valid,
    input logic                       part_ready,
    input mv_part_t                   part,
    input logic                       pix_valid,
    input logic                       pix_ready,
    input ref_row_t   [          1:0] pix_rows,
    input logic                       pix_two,
    input logic                       pix_last,
    input logic                       pred_valid,
    input logic                       pred_ready,
    input logic       [MB_ADDR_W-1:0] pred_mb_addr,
    input logic       [    BLK_W-1:0] pred_blk,
    input blk_pix_t                   pred_pix,
    input logic                       tab_valid,
    input logic                       tab_bank,
    input logic                       hdr_valid,
    input slice_hdr_t                 hdr,
    input logic                       release_valid,
    input logic                       release_bank,

    // Internals
    input logic       beat_error,
    input logic [1:0] live,
    input logic       ctx_valid,
    input ctx_t       ctx
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_part_stable :
  assert property (part_valid && !part_ready |=> part_valid && $stable(part));

  a_pix_stable :
  assert property (pix_valid && !pix_ready |=> pix_valid && $stable({pix_rows, pix_two, pix_last}));

  logic [MB_ADDR_W+BLK_W+$bits(blk_pix_t)-1:0] pred_out;

  assign pred_out = {pred_mb_addr, pred_blk, pred_pix};

  a_pred_stable :
  assert property (pred_valid && !pred_ready |=> pred_valid && $stable(pred_out));

  // Window rows arrive in the shape the partition sequence implies
  a_beat_shape :
  assert property (!beat_error);

  // ==========================================================================
  // Block order: 24 blocks a macroblock, one macroblock address each
  // ==========================================================================
  logic [    BLK_W-1:0] next_blk;
  logic [MB_ADDR_W-1:0] mb_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_blk <= '0;
      mb_addr  <= '0;
    end else if (pred_valid && pred_ready) begin
      next_blk <= pred_blk == BLK_W'(23) ? '0 : pred_blk + 1'b1;
      mb_addr  <= pred_mb_addr;
    end
  end

  a_block_order :
  assert property (pred_valid |-> pred_blk == next_blk);

  a_block_mb :
  assert property (pred_valid && pred_blk != '0 |-> pred_mb_addr == mb_addr);

  // ==========================================================================
  // Slice banks: written only while this unit holds no slice in them
  // ==========================================================================
  a_table_write_free :
  assert property (tab_valid |-> !live[tab_bank]);

  a_header_free :
  assert property (hdr_valid |-> !live[hdr.bank]);

  a_release_not_live :
  assert property (release_valid |-> !live[release_bank]);

  // ==========================================================================
  // Datapath ranges, ITU-T H.264 clause 8.4.2.3
  // ==========================================================================
  // Explicit weights are 8-bit signed, implicit ones lie in [-64, 128]
  function automatic logic weight_ok(input wgt_t w);
    return int'(w.w0) >= -128 && int'(w.w0) <= 128 && int'(w.w1) >= -128 && int'(w.w1) <= 128;
  endfunction

  a_weight_range :
  assert property (ctx_valid |-> weight_ok(ctx.luma) && weight_ok(ctx.cb) && weight_ok(ctx.cr));

endmodule

bind ids_mci ids_mci_chk #(
    .SMALL(SMALL)
) u_ids_mci_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .part_valid   (part.valid),
    .part_ready   (part.ready),
    .part         (part.part),
    .pix_valid    (ref_pix.valid),
    .pix_ready    (ref_pix.ready),
    .pix_rows     (ref_pix.rows),
    .pix_two      (ref_pix.two),
    .pix_last     (ref_pix.last),
    .pred_valid   (pred.valid),
    .pred_ready   (pred.ready),
    .pred_mb_addr (pred.mb_addr),
    .pred_blk     (pred.blk),
    .pred_pix     (pred.pix),
    .tab_valid    (slice.tab_valid),
    .tab_bank     (slice.tab_bank),
    .hdr_valid    (slice.hdr_valid),
    .hdr          (slice.hdr),
    .release_valid(slice.mci_release),
    .release_bank (slice.mci_release_bank),
    .beat_error   (beat_error),
    .live         (u_wgt.live),
    .ctx_valid    (ctx_valid),
    .ctx          (ctx)
);
