// ============================================================================
// ids_ipr_chk.sv : ids_ipr port protocol and block order checks
// ============================================================================

module ids_ipr_chk
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     mbaff,
    input logic                     info_valid,
    input logic                     info_ready,
    input mb_info_t                 info_info,
    input logic                     resid_valid,
    input logic                     resid_ready,
    input logic     [MB_ADDR_W-1:0] resid_mb_addr,
    input logic     [    BLK_W-1:0] resid_blk,
    input logic                     resid_coded,
    input logic                     resid_pcm,
    input blk_res_t                 resid_res,
    input logic                     pred_valid,
    input logic                     pred_ready,
    input logic     [MB_ADDR_W-1:0] pred_mb_addr,
    input logic     [    BLK_W-1:0] pred_blk,
    input blk_pix_t                 pred_pix,
    input logic                     recon_valid,
    input logic                     recon_ready,
    input logic     [MB_ADDR_W-1:0] recon_mb_addr,
    input logic     [    BLK_W-1:0] recon_blk,
    input blk_pix_t                 recon_pix,
    input mb_info_t                 cur,
    input logic     [    BLK_W-1:0] blk_idx,
    input logic                     resid_q_pop,
    input logic                     pred_q_pop,
    input logic                     out_push,
    input logic                     out_ready
);

  localparam int unsigned SHADOW_DEPTH = 4;
  localparam logic [BLK_W-1:0] LAST_BLK = BLK_W'(23);

  // ==========================================================================
  // Source protocols
  // ==========================================================================
  a_info_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid && !info_ready |=> info_valid && $stable(
      info_info
  ));

  a_resid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      resid_valid && !resid_ready |=> resid_valid && $stable(
      resid_mb_addr
  ) && $stable(
      resid_blk
  ) && $stable(
      resid_pcm
  ) && $stable(
      resid_res
  ));

  a_pred_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pred_valid && !pred_ready |=> pred_valid && $stable(
      pred_mb_addr
  ) && $stable(
      pred_blk
  ) && $stable(
      pred_pix
  ));

  a_resid_uncoded_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      resid_valid && !resid_coded && !resid_pcm |-> resid_res == '0);

  // The line store and the left column assume raster order, of pairs in
  // MBAFF pictures
  logic [MB_X_W-1:0] prev_x;
  logic [MB_Y_W-1:0] prev_y;
  logic              prev_last;
  logic              prev_field;
  logic              next_in_row;
  logic              next_row;
  logic              next_pair;
  logic              next_pair_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_last <= 1'b1;
    end else if (info_valid && info_ready) begin
      prev_x     <= info_info.mb_x;
      prev_y     <= info_info.mb_y;
      prev_last  <= info_info.last;
      prev_field <= info_info.field;
    end
  end

  assign next_in_row   = (info_info.mb_x == prev_x + 1'b1) && (info_info.mb_y == prev_y);
  assign next_row      = (info_info.mb_x == '0) && (info_info.mb_y == prev_y + 1'b1);
  assign next_pair     = (info_info.mb_x == prev_x + 1'b1) && (info_info.mb_y == prev_y - 1'b1);
  assign next_pair_row = (info_info.mb_x == '0) && (info_info.mb_y == prev_y + 1'b1);

  a_raster_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid && info_ready |->
      prev_last ? (info_info.mb_x == '0 && info_info.mb_y == '0) :
      !mbaff ? (next_in_row || next_row) :
      !prev_y[0] ? (info_info.mb_x == prev_x && info_info.mb_y == prev_y + 1'b1 && info_info.bottom) :
      ((next_pair || next_pair_row) && !info_info.bottom));

  // Both macroblocks of a pair share the pair's column and field mode
  a_pair_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid && info_ready && mbaff && info_info.bottom |-> info_info.field == prev_field);

  // A frame bottom macroblock has no top-right neighbour (table 6-4)
  a_frame_bottom_no_c :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid && info_ready && mbaff && info_info.bottom && !info_info.field |->
      !info_info.avail.c);

  a_line_store_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid && info_ready |-> 32'(info_info.mb_x) < max_width_mbs(
      SMALL
  ));

  // ==========================================================================
  // Output protocol and order
  // ==========================================================================
  logic [    BLK_W-1:0] expect_blk;
  logic [MB_ADDR_W-1:0] expect_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_blk <= '0;
    end else if (recon_valid && recon_ready) begin
      expect_blk <= (recon_blk == LAST_BLK) ? '0 : recon_blk + 1'b1;
      if (recon_blk == '0) expect_addr <= recon_mb_addr;
    end
  end

  a_recon_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_valid && !recon_ready |=> recon_valid && $stable(
      recon_mb_addr
  ) && $stable(
      recon_blk
  ) && $stable(
      recon_pix
  ));

  a_recon_order :
  assert property (@(posedge clk) disable iff (!rst_n) recon_valid |-> recon_blk == expect_blk);

  a_recon_same_mb :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_valid && recon_blk != '0 |-> recon_mb_addr == expect_addr);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);

  // ==========================================================================
  // Input blocks meet their macroblock
  // ==========================================================================
  // Shadow queues follow the two input queues, so each popped block can be
  // compared with the macroblock and block being issued.
  localparam int unsigned PTR_W = $clog2(SHADOW_DEPTH);

  logic [SHADOW_DEPTH-1:0][  MB_ADDR_W+BLK_W:0] resid_shadow;
  logic [SHADOW_DEPTH-1:0][MB_ADDR_W+BLK_W-1:0] pred_shadow;
  logic [       PTR_W-1:0]                      resid_wr;
  logic [       PTR_W-1:0]                      resid_rd;
  logic [         PTR_W:0]                      resid_count;
  logic [       PTR_W-1:0]                      pred_wr;
  logic [       PTR_W-1:0]                      pred_rd;
  logic [         PTR_W:0]                      pred_count;
  logic                                         resid_push;
  logic                                         pred_push;

  assign resid_push = resid_valid && resid_ready;
  assign pred_push  = pred_valid && pred_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resid_wr    <= '0;
      resid_rd    <= '0;
      resid_count <= '0;
      pred_wr     <= '0;
      pred_rd     <= '0;
      pred_count  <= '0;
    end else begin
      if (resid_push) begin
        resid_shadow[resid_wr] <= {resid_mb_addr, resid_blk, resid_pcm};
        resid_wr               <= resid_wr + 1'b1;
      end
      if (resid_q_pop) resid_rd <= resid_rd + 1'b1;
      resid_count <= resid_count + (PTR_W + 1)'(resid_push) - (PTR_W + 1)'(resid_q_pop);

      if (pred_push) begin
        pred_shadow[pred_wr] <= {pred_mb_addr, pred_blk};
        pred_wr              <= pred_wr + 1'b1;
      end
      if (pred_q_pop) pred_rd <= pred_rd + 1'b1;
      pred_count <= pred_count + (PTR_W + 1)'(pred_push) - (PTR_W + 1)'(pred_q_pop);
    end
  end

  a_resid_pop_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      resid_q_pop |-> resid_count != '0
      && resid_shadow[resid_rd][MB_ADDR_W+BLK_W:1] == {cur.mb_addr, blk_idx});

  a_resid_pcm_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      resid_q_pop |-> resid_shadow[resid_rd][0] == (cur.mb_class == MBC_I_PCM));

  a_pred_pop_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      pred_q_pop |-> pred_count != '0 && pred_shadow[pred_rd] == {cur.mb_addr, blk_idx});

  a_pred_inter_only :
  assert property (@(posedge clk) disable iff (!rst_n) pred_q_pop |-> !cur.intra);

endmodule

bind ids_ipr ids_ipr_chk #(
    .SMALL(SMALL)
) u_ipr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mbaff        (mbaff),
    .info_valid   (info.valid),
    .info_ready   (info.ready),
    .info_info    (info.info),
    .resid_valid  (resid.valid),
    .resid_ready  (resid.ready),
    .resid_mb_addr(resid.mb_addr),
    .resid_blk    (resid.blk),
    .resid_coded  (resid.coded),
    .resid_pcm    (resid.pcm),
    .resid_res    (resid.res),
    .pred_valid   (pred.valid),
    .pred_ready   (pred.ready),
    .pred_mb_addr (pred.mb_addr),
    .pred_blk     (pred.blk),
    .pred_pix     (pred.pix),
    .recon_valid  (recon.valid),
    .recon_ready  (recon.ready),
    .recon_mb_addr(recon.mb_addr),
    .recon_blk    (recon.blk),
    .recon_pix    (recon.pix),
    .cur          (cur),
    .blk_idx      (blk_idx),
    .resid_q_pop  (resid_q_pop),
    .pred_q_pop   (pred_q_pop),
    .out_push     (s2_valid),
    .out_ready    (out_ready)
);
