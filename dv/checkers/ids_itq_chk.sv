// ============================================================================
// ids_itq_chk.sv : ids_itq protocol, ordering and range invariants
// ============================================================================

module ids_itq_chk
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Residual buffer writes
    input logic wr_valid,
    input logic wr_ready,
    input logic commit,
    input logic discard,
    input logic commit_pcm,

    // Macroblock records and residual blocks
    input logic                     info_valid,
    input logic                     info_ready,
    input mb_info_t                 info,
    input logic                     resid_valid,
    input logic                     resid_ready,
    input logic     [MB_ADDR_W-1:0] resid_mb_addr,
    input logic     [    BLK_W-1:0] resid_blk,
    input logic                     resid_coded,
    input logic                     resid_pcm,
    input blk_res_t                 resid_res,

    // Internal state
    input logic           slot_pop,
    input logic           slot_valid,
    input logic           slot_pcm,
    input logic           blk_fifo_push,
    input logic           blk_fifo_ready,
    input logic     [1:0] quad_cnt,
    input logic           stage_range,
    input err_vec_t       itq_err
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (commit || discard) |-> !wr_valid);

  a_commit_or_discard :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && discard));

  a_commit_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> wr_ready);

  a_info_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   info_valid && !info_ready |=> info_valid && $stable(
      info
  ));

  a_resid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resid_valid && !resid_ready |=> resid_valid && $stable(
      {resid_mb_addr, resid_blk, resid_coded, resid_pcm, resid_res}
  ));

  // ==========================================================================
  // Internal invariants
  // ==========================================================================
  a_pop_committed :
  assert property (@(posedge clk) disable iff (!rst_n) slot_pop |-> slot_valid);

  // I_PCM slots go with I_PCM records only
  a_pcm_class :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_pop |-> slot_pcm == (info.mb_class == MBC_I_PCM));

  a_blk_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) blk_fifo_push |-> blk_fifo_ready);

  a_quad_credit :
  assert property (@(posedge clk) disable iff (!rst_n) quad_cnt <= 2'd2);

  a_range_reported :
  assert property (@(posedge clk) disable iff (!rst_n) stage_range |=> itq_err[ERR_RANGE]);

  a_only_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (itq_err & ~(err_vec_t'(1) << ERR_RANGE)) == '0);

  // ==========================================================================
  // Residual output: 24 blocks per macroblock, in record order, in range
  // ==========================================================================
  logic [MB_ADDR_W-1:0] pending_q    [$];
  logic [    BLK_W-1:0] expect_blk_q;
  logic                 coded_ok;
  logic                 range_ok;

  always_comb begin
    coded_ok = (resid_coded == (resid_res != '0));
    range_ok = 1'b1;
    for (int p = 0; p < 16; p++) begin
      if (resid_pcm && ($signed(resid_res[p]) < 0 || $signed(resid_res[p]) > 255)) range_ok = 1'b0;
      if (!resid_pcm && ($signed(resid_res[p]) < -512 || $signed(resid_res[p]) > 512))
        range_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q.delete();
      expect_blk_q <= '0;
    end else begin
      if (info_valid && info_ready && info.resid) pending_q.push_back(info.mb_addr);
      if (resid_valid && resid_ready) begin
        a_resid_expected : assert (pending_q.size() != 0);
        if (pending_q.size() != 0) begin
          a_resid_mb_order : assert (resid_mb_addr == pending_q[0]);
        end
        a_resid_blk_order : assert (resid_blk == expect_blk_q);
        a_resid_coded : assert (coded_ok);
        a_resid_range : assert (range_ok);
        if (resid_blk == BLK_W'(23)) begin
          expect_blk_q <= '0;
          if (pending_q.size() != 0) void'(pending_q.pop_front());
        end else begin
          expect_blk_q <= expect_blk_q + 1'b1;
        end
      end
    end
  end

  // commit_pcm is only a qualifier of commit
  logic unused_ok;
  assign unused_ok = commit_pcm;

endmodule

bind ids_itq ids_itq_chk u_ids_itq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid      (coef.wr_valid),
    .wr_ready      (coef.wr_ready),
    .commit        (coef.commit),
    .discard       (coef.discard),
    .commit_pcm    (coef.commit_pcm),
    .info_valid    (info.valid),
    .info_ready    (info.ready),
    .info          (info.info),
    .resid_valid   (resid.valid),
    .resid_ready   (resid.ready),
    .resid_mb_addr (resid.mb_addr),
    .resid_blk     (resid.blk),
    .resid_coded   (resid.coded),
    .resid_pcm     (resid.pcm),
    .resid_res     (resid.res),
    .slot_pop      (slot_pop),
    .slot_valid    (slot_valid),
    .slot_pcm      (slot_pcm),
    .blk_fifo_push (t4_valid),
    .blk_fifo_ready(u_blk_fifo.in_ready),
    .quad_cnt      (quad_cnt_q),
    .stage_range   (scale_range || t4_range || t8_range),
    .itq_err       (pic.itq_err)
);
