// ============================================================================
// ids_mbp_mvpred.sv : motion vector predictor of one partition, both lists
// ============================================================================

// Two stages: neighbour selection with the vector compares, then the
// reference match and the final choice. The inputs are held for both cycles.
module ids_mbp_mvpred
  import ids_pkg::*;
  import ids_mbp_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic   [1:0]       pred_x,
    input  logic   [1:0]       pred_y,
    input  logic   [2:0]       pred_w,
    input  shape_e             pred_shape,
    input  logic               pred_idx,
    input  ridx_t  [1:0]       pred_ref,
    input  mot_t   [1:0][15:0] cur,
    // Only the motion neighbours are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  nbr_t               nbr,
    /* verilator lint_on UNUSEDSIGNAL */
    output mot_t   [1:0]       nb_a,
    output mot_t   [1:0]       nb_b,
    output mot_t   [1:0]       nb_c,
    output mv_t    [1:0]       mvp
);

  // ==========================================================================
  // Neighbours A, B and C (C replaced by D when not available)
  // ==========================================================================
  mot_t [1:0] nb_a_d;
  mot_t [1:0] nb_b_d;
  mot_t [1:0] nb_c_d;

  always_comb begin
    logic [2:0] cx;
    logic [3:0] own;
    mot_t       c;
    mot_t       d;
    own = blk_idx(pred_x, pred_y);
    cx  = 3'(pred_x) + pred_w;
    for (int l = 0; l < 2; l++) begin
      nb_a_d[l] = (pred_x == 0) ? nbr.a[l][pred_y] : cur[l][blk_idx(pred_x-1'b1, pred_y)];
      nb_b_d[l] = (pred_y == 0) ? nbr.b[l][pred_x] : cur[l][blk_idx(pred_x, pred_y-1'b1)];
      if (pred_y == 0) begin
        c = (cx == 3'd4) ? nbr.c[l] : nbr.b[l][cx[1:0]];
        d = (pred_x == 0) ? nbr.d[l] : nbr.b[l][pred_x-1'b1];
      end else begin
        if ((cx == 3'd4) || (blk_idx(cx[1:0], pred_y - 1'b1) > own)) begin
          c.ref_idx = REF_NA;
          c.mv      = '0;
        end else begin
          c = cur[l][blk_idx(cx[1:0], pred_y-1'b1)];
        end
        d = (pred_x == 0) ? nbr.dl[l][pred_y] : cur[l][blk_idx(pred_x-1'b1, pred_y-1'b1)];
      end
      nb_c_d[l] = (c.ref_idx == REF_NA) ? d : c;
    end
  end

  // ==========================================================================
  // Stage register
  // ==========================================================================
  mot_t [1:0]           sel_a;
  mot_t [1:0]           sel_b;
  mot_t [1:0]           sel_c;
  logic [1:0][1:0][2:0] sel_gt;  // [list][y, x][a > b, b > c, a > c]
  logic [1:0][1:0][2:0] gt_q;

  assign sel_a = nb_a_d;
  assign sel_b = nb_b_d;
  assign sel_c = nb_c_d;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < 2; k++) begin
        sel_gt[l][k][2] = $signed(sel_a[l].mv[k]) > $signed(sel_b[l].mv[k]);
        sel_gt[l][k][1] = $signed(sel_b[l].mv[k]) > $signed(sel_c[l].mv[k]);
        sel_gt[l][k][0] = $signed(sel_a[l].mv[k]) > $signed(sel_c[l].mv[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nb_a <= '0;
      nb_b <= '0;
      nb_c <= '0;
      gt_q <= '0;
    end else begin
      nb_a <= sel_a;
      nb_b <= sel_b;
      nb_c <= sel_c;
      gt_q <= sel_gt;
    end
  end

  // ==========================================================================
  // Directional, single-match and median predictors
  // ==========================================================================
  always_comb begin
    mot_t  a;
    mot_t  b;
    mot_t  c;
    ridx_t r;
    logic  ma;
    logic  mb;
    logic  mc;
    mv_t   p;
    for (int l = 0; l < 2; l++) begin
      a  = nb_a[l];
      b  = nb_b[l];
      c  = nb_c[l];
      r  = pred_ref[l];
      ma = (a.ref_idx == r);
      mb = (b.ref_idx == r);
      mc = (c.ref_idx == r);
      if ((pred_shape == SHAPE_16X8) && !pred_idx && mb) begin
        p = b.mv;
      end else if ((pred_shape == SHAPE_16X8) && pred_idx && ma) begin
        p = a.mv;
      end else if ((pred_shape == SHAPE_8X16) && !pred_idx && ma) begin
        p = a.mv;
      end else if ((pred_shape == SHAPE_8X16) && pred_idx && mc) begin
        p = c.mv;
      end else if ((b.ref_idx == REF_NA) && (c.ref_idx == REF_NA) && (a.ref_idx != REF_NA)) begin
        p = a.mv;
      end else if (ma && !mb && !mc) begin
        p = a.mv;
      end else if (!ma && mb && !mc) begin
        p = b.mv;
      end else if (!ma && !mb && mc) begin
        p = c.mv;
      end else begin
        for (int k = 0; k < 2; k++) begin
          if (gt_q[l][k][2] == gt_q[l][k][1]) p[k] = b.mv[k];
          else if (gt_q[l][k][2] != gt_q[l][k][0]) p[k] = a.mv[k];
          else p[k] = c.mv[k];
        end
      end
      mvp[l] = p;
    end
  end

endmodule
