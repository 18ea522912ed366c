// ============================================================================
// ids_dbf_strength.sv : boundary strength and filter thresholds of an op
// ============================================================================

// Line k of a step is line op_g * LINES + k of the segment. Luma left-edge
// strengths are kept per row and the others per segment, for the chroma ops
// that follow.
module ids_dbf_strength
  import ids_pkg::*;
  import ids_dbf_pkg::*;
#(
    parameter  int unsigned LINES   = 4,
    localparam int unsigned GROUP_W = (LINES < 4) ? $clog2(4 / LINES) : 1
) (
    input  logic                               clk,
    input  logic                               issue,
    input  logic                               mbaff,
    input  logic        [    GROUP_W-1:0]      op_g,
    input  logic                               op_vertical,
    input  logic                               op_chroma,
    input  logic                               op_comp,
    input  logic        [            1:0]      op_edge,
    input  logic        [            1:0]      op_seg,
    input  logic                               op_mb_edge,
    input  logic        [            1:0]      op_bs_slot,
    input  logic        [            1:0]      op_p_src,
    input  logic        [            3:0][6:0] op_p_ptr,
    input  logic        [            3:0][6:0] op_q_ptr,
    input  logic        [            3:0][3:0] op_q_luma_row,
    // The record's address, position and pair fields are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dbf_info_t                          cur,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               cur_field,
    input  logic                               has_top,
    input  edge_par_t                          p_par,
    input  logic        [SLICE_NUM_W-1:0]      left_slice,
    input  logic signed [            4:0]      cb_offset,
    input  logic signed [            4:0]      cr_offset,
    output logic        [      LINES-1:0][2:0] line_bs,
    output logic        [            7:0]      alpha,
    output logic        [            4:0]      beta,
    output logic        [            2:0][4:0] tc0
);

  logic                               left_en;
  logic                               top_en;
  logic                               inner_en;
  logic                               edge_en;
  logic                               p_intra;
  logic                               p_field;
  logic    [LINES-1:0]                p_coded;
  logic    [LINES-1:0]                q_coded;
  ref_id_t [      1:0]                p_ref;
  logic    [      1:0][1:0][MV_W-1:0] p_mv;
  ref_id_t [      1:0]                q_ref;
  logic    [      1:0][1:0][MV_W-1:0] q_mv;
  logic    [LINES-1:0][2:0]           bs_calc;
  logic    [      3:0][3:0][     2:0] bs_tab;  // [slot][segment]
  logic    [     15:0][2:0]           bs_row;  // left edge, by luma row
  logic    [      5:0]                qp_p;

  assign inner_en = (cur.disable_deblocking_idc != 2'd1);

  assign left_en = inner_en && (cur.mb_x != '0) &&
      !(cur.disable_deblocking_idc == 2'd2 && left_slice != cur.slice_num);
  assign top_en = inner_en && has_top &&
      !(cur.disable_deblocking_idc == 2'd2 && p_par.slice_num != cur.slice_num);

  // Horizontal edges take the blocks of p0 and q0 for every line
  always_comb begin
    logic [1:0] line;
    logic [1:0] p_line;
    logic [1:0] q_line;
    logic [3:0] p_blk;
    logic [3:0] q_blk;
    edge_en = (op_edge == 2'd0) ? (op_vertical ? left_en : top_en) :
        (inner_en && (!cur.transform_8x8 || !op_edge[0]));
    p_intra = (op_p_src == SRC_CUR) ? cur.intra : p_par.intra;
    p_field = (op_p_src == SRC_CUR) ? cur_field : p_par.field;
    qp_p = (op_p_src == SRC_CUR) ? cur.qp_y : p_par.qp_y;
    for (int k = 0; k < LINES; k++) begin
      line   = 2'(int'(op_g) * LINES + k);
      p_line = op_vertical ? line : 2'd3;
      q_line = op_vertical ? line : 2'd0;
      p_blk  = op_p_ptr[p_line][5:2];
      q_blk  = op_q_ptr[q_line][5:2];
      case (op_p_src)
        SRC_CUR:  p_coded[k] = blk_coded(cur.nonzero, cur.transform_8x8, p_blk);
        SRC_LEFT: p_coded[k] = p_par.coded[{p_blk[3], p_blk[1]}];
        default:  p_coded[k] = p_par.coded[op_seg];
      endcase
      q_coded[k] = blk_coded(cur.nonzero, cur.transform_8x8, q_blk);
    end
    p_blk = op_p_ptr[op_vertical?2'd0 : 2'd3][5:2];
    q_blk = op_q_ptr[0][5:2];
    for (int l = 0; l < 2; l++) begin
      q_ref[l] = cur.ref_id[l][q_blk[3:2]];
      q_mv[l]  = cur.mv[l][q_blk];
      if (op_p_src == SRC_CUR) begin
        p_ref[l] = cur.ref_id[l][p_blk[3:2]];
        p_mv[l]  = cur.mv[l][p_blk];
      end else if (op_p_src == SRC_LEFT) begin
        p_ref[l] = p_par.ref_id[l][{p_blk[3], p_blk[1]}>>1];
        p_mv[l]  = p_par.mv[l][{p_blk[3], p_blk[1]}];
      end else begin
        p_ref[l] = p_par.ref_id[l][op_seg>>1];
        p_mv[l]  = p_par.mv[l][op_seg];
      end
    end
  end

  ids_dbf_bs #(
      .LINES(LINES)
  ) u_bs (
      .mb_edge    (op_mb_edge),
      .bs4_allowed((mbaff && op_vertical) || (!p_field && !cur_field)),
      .mixed      (op_mb_edge && (p_field != cur_field)),
      .field      (cur_field),
      .p_intra    (p_intra),
      .p_coded    (p_coded),
      .p_ref      (p_ref),
      .p_mv       (p_mv),
      .q_intra    (cur.intra),
      .q_coded    (q_coded),
      .q_ref      (q_ref),
      .q_mv       (q_mv),
      .bs         (bs_calc)
  );

  // Chroma lines take the strength of the luma line at twice their position;
  // on the left edge through the per-row table, elsewhere by segment.
  always_comb begin
    logic [1:0] line;
    for (int k = 0; k < LINES; k++) begin
      line = 2'(int'(op_g) * LINES + k);
      if (!op_chroma) line_bs[k] = edge_en ? bs_calc[k] : 3'd0;
      else if (op_mb_edge && op_vertical) line_bs[k] = bs_row[op_q_luma_row[line]];
      else line_bs[k] = bs_tab[op_bs_slot][{op_seg[0], line[1]}];
    end
  end

  always_ff @(posedge clk) begin
    logic [1:0] line;
    if (issue && !op_chroma) begin
      if (op_mb_edge && op_vertical) begin
        for (int k = 0; k < LINES; k++) begin
          line = 2'(int'(op_g) * LINES + k);
          bs_row[op_q_luma_row[line]] <= line_bs[k];
        end
      end else if (op_mb_edge || op_edge == 2'd2) begin
        bs_tab[op_bs_slot][op_seg] <= line_bs[0];
      end
    end
  end

  ids_dbf_thresh u_thresh (
      .qp_p(qp_p),
      .qp_q(cur.qp_y),
      .chroma(op_chroma),
      .chroma_offset(op_comp ? cr_offset : cb_offset),
      .offset_a(cur.filter_offset_a),
      .offset_b(cur.filter_offset_b),
      .alpha(alpha),
      .beta(beta),
      .tc0(tc0)
  );

endmodule
