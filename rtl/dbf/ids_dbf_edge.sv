// ============================================================================
// ids_dbf_edge.sv : edge op issue and filter pipeline
// ============================================================================

// Ops issue in a fixed order and pass through decode, read and two filter
// stages. The banks' registered read is the read stage register, so an op
// writes its slices three cycles after its read. Ops that share slices are at
// least four cycles apart, which covers that latency, so the pipeline needs no
// hazard check. An op is read once and written once, whole slices with the
// unchanged samples as read, after its last line group.
module ids_dbf_edge
  import ids_pkg::*;
  import ids_dbf_pkg::*;
#(
    parameter int unsigned LINES = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start_mb,
    input  logic                   run,
    input  logic                   mbaff,
    input  dbf_info_t              cur,
    input  logic                   cur_field,
    input  logic                   cur_bottom,
    input  logic                   left_field,
    input  logic                   above_field,
    input  logic                   has_top,
    input  logic                   top_ready,
    input  edge_par_t   [1:0]      left_par,
    input  edge_par_t   [1:0]      top_par,
    input  edge_par_t              pair_bottom,
    input  logic signed [4:0]      cb_offset,
    input  logic signed [4:0]      cr_offset,
    output logic                   rd_valid,
    output logic                   top_reading,
    output logic                   left_reading,
    output logic                   rd_p_en,
    output logic        [1:0]      rd_p_src,
    output logic                   rd_p_mb,
    output logic        [3:0][6:0] rd_p_ptr,
    output logic        [3:0][6:0] rd_q_ptr,
    input  blk_t                   p_read,
    input  blk_t                   q_read,
    output logic                   wb_valid,
    output logic        [1:0]      wb_p_src,
    output logic                   wb_p_mb,
    output logic        [3:0][6:0] wb_p_ptr,
    output logic        [3:0][6:0] wb_q_ptr,
    output slice_t      [3:0]      wb_p_data,
    output slice_t      [3:0]      wb_q_data,
    output logic        [3:0]      wb_p_en,
    output logic        [3:0]      wb_q_en,
    output logic                   luma_left_done,
    output logic                   left_done,
    output logic                   luma_top_done,
    output logic                   top_done,
    output logic                   ops_done
);

  localparam int unsigned GROUPS = 4 / LINES;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned OP_W = 6;
  localparam logic [OP_W-1:0] OP_LUMA_TOP_LAST = OP_W'(27);
  localparam logic [OP_W-1:0] OP_CHROMA_TOP_LAST = OP_W'(47);
  localparam logic [OP_W-1:0] OP_LUMA_LEFT_LAST = OP_W'(3);
  localparam logic [OP_W-1:0] OP_LEFT_LAST = OP_W'(7);
  localparam logic [OP_W-1:0] OP_LAST = OP_W'(55);

  // ==========================================================================
  // Edge segment sequence
  // ==========================================================================
  // Each op covers one 4-line segment in GROUPS steps of LINES lines. The
  // second field passes of the top edges run only for a frame macroblock
  // under a field pair.
  logic [   OP_W-1:0]      op_n;
  logic [GROUP_W-1:0]      op_g;
  logic                    issue;
  logic                    ops_issued;
  logic                    two_pass;
  logic                    op_vertical;
  logic                    op_chroma;
  logic                    op_comp;
  logic [        1:0]      op_edge;
  logic [        1:0]      op_seg;
  logic                    op_mb_edge;
  logic [        1:0]      op_p_src;
  logic                    op_p_mb;
  logic [        3:0][6:0] op_p_ptr;
  logic [        3:0][6:0] op_q_ptr;
  logic [        3:0][3:0] op_q_luma_row;
  logic [        1:0]      op_bs_slot;
  logic [        5:0]      op_t_last;
  logic [        5:0]      op_lt_last;

  assign two_pass = !cur_field && !cur_bottom && above_field;
  assign op_t_last = two_pass ? 6'd51 : 6'd47;
  assign op_lt_last = two_pass ? 6'd31 : 6'd27;

  // The horizontal edges wait for the rows above
  assign issue = run && !ops_issued && (op_n < OP_W'(24) || top_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_n       <= '0;
      op_g       <= '0;
      ops_issued <= 1'b0;
    end else if (start_mb) begin
      op_n       <= '0;
      op_g       <= '0;
      ops_issued <= 1'b0;
    end else if (issue) begin
      op_g <= (op_g == GROUP_W'(GROUPS - 1)) ? '0 : op_g + 1'b1;
      if (op_g == GROUP_W'(GROUPS - 1)) begin
        if (!two_pass && (op_n == OP_LUMA_TOP_LAST || op_n == OP_CHROMA_TOP_LAST))
          op_n <= op_n + OP_W'(5);
        else op_n <= op_n + 1'b1;
        if (op_n == OP_LAST) ops_issued <= 1'b1;
      end
    end
  end

  ids_dbf_op u_op (
      .op_n       (op_n),
      .mbaff      (mbaff),
      .cur_field  (cur_field),
      .cur_bottom (cur_bottom),
      .left_field (left_field),
      .above_field(above_field),
      .vertical   (op_vertical),
      .chroma     (op_chroma),
      .comp       (op_comp),
      .edge_n     (op_edge),
      .seg        (op_seg),
      .mb_edge    (op_mb_edge),
      .p_src      (op_p_src),
      .p_mb       (op_p_mb),
      .p_ptr      (op_p_ptr),
      .q_ptr      (op_q_ptr),
      .q_luma_row (op_q_luma_row),
      .bs_slot    (op_bs_slot)
  );

  // ==========================================================================
  // Boundary strength and thresholds
  // ==========================================================================
  edge_par_t                  p_par;
  logic      [LINES-1:0][2:0] line_bs;
  logic      [      7:0]      th_alpha;
  logic      [      4:0]      th_beta;
  logic      [      2:0][4:0] th_tc0;

  always_comb begin
    case (op_p_src)
      SRC_LEFT: p_par = left_par[op_p_mb];
      SRC_TOP:  p_par = top_par[op_p_mb];
      default:  p_par = pair_bottom;
    endcase
  end

  ids_dbf_strength #(
      .LINES(LINES)
  ) u_strength (
      .clk          (clk),
      .issue        (issue),
      .mbaff        (mbaff),
      .op_g         (op_g),
      .op_vertical  (op_vertical),
      .op_chroma    (op_chroma),
      .op_comp      (op_comp),
      .op_edge      (op_edge),
      .op_seg       (op_seg),
      .op_mb_edge   (op_mb_edge),
      .op_bs_slot   (op_bs_slot),
      .op_p_src     (op_p_src),
      .op_p_ptr     (op_p_ptr),
      .op_q_ptr     (op_q_ptr),
      .op_q_luma_row(op_q_luma_row),
      .cur          (cur),
      .cur_field    (cur_field),
      .has_top      (has_top),
      .p_par        (p_par),
      .left_slice   (left_par[0].slice_num),
      .cb_offset    (cb_offset),
      .cr_offset    (cr_offset),
      .line_bs      (line_bs),
      .alpha        (th_alpha),
      .beta         (th_beta),
      .tc0          (th_tc0)
  );

  // ==========================================================================
  // Decode stage
  // ==========================================================================
  // Strength and thresholds are registered a cycle ahead of the block read,
  // which keeps the read-to-write latency of the samples at three cycles.
  logic                    ds_valid;
  logic [   OP_W-1:0]      ds_n;
  logic [GROUP_W-1:0]      ds_g;
  logic                    ds_vertical;
  logic                    ds_chroma;
  logic [  LINES-1:0][2:0] ds_bs;
  logic [        7:0]      ds_alpha;
  logic [        4:0]      ds_beta;
  logic [        2:0][4:0] ds_tc0;
  logic [        1:0]      ds_p_src;
  logic                    ds_p_mb;
  logic [        3:0][6:0] ds_p_ptr;
  logic [        3:0][6:0] ds_q_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) ds_valid <= 1'b0;
    else ds_valid <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ds_n        <= op_n;
      ds_g        <= op_g;
      ds_vertical <= op_vertical;
      ds_chroma   <= op_chroma;
      ds_p_src    <= op_p_src;
      ds_p_mb     <= op_p_mb;
      ds_p_ptr    <= op_p_ptr;
      ds_q_ptr    <= op_q_ptr;
      ds_bs       <= line_bs;
      ds_alpha    <= th_alpha;
      ds_beta     <= th_beta;
      ds_tc0      <= th_tc0;
    end
  end

  // The left macroblock of a picture's first column is absent and its slot
  // may be stale, so those reads are dropped. Line groups after the first
  // reuse the read data, which the banks hold.
  assign rd_valid = ds_valid && (ds_g == '0);

  // Every group of an op that reads the rows above keeps their bank outputs
  assign top_reading = ds_valid && (ds_p_src == SRC_TOP);
  assign left_reading = ds_valid && (ds_p_src == SRC_LEFT);
  assign rd_p_en = !(ds_p_src == SRC_LEFT && cur.mb_x == '0);
  assign rd_p_src = ds_p_src;
  assign rd_p_mb = ds_p_mb;
  assign rd_p_ptr = ds_p_ptr;
  assign rd_q_ptr = ds_q_ptr;

  // ==========================================================================
  // Read stage
  // ==========================================================================
  logic                    rs_valid;
  logic [   OP_W-1:0]      rs_n;
  logic [GROUP_W-1:0]      rs_g;
  logic                    rs_vertical;
  logic                    rs_chroma;
  logic [        1:0]      rs_p_src;
  logic                    rs_p_mb;
  logic [        3:0][6:0] rs_p_ptr;
  logic [        3:0][6:0] rs_q_ptr;
  blk_t                    rs_p;
  blk_t                    rs_q;
  logic [  LINES-1:0][2:0] rs_bs;

  assign rs_p = p_read;
  assign rs_q = q_read;
  logic [7:0]      rs_alpha;
  logic [4:0]      rs_beta;
  logic [2:0][4:0] rs_tc0;

  always_ff @(posedge clk) begin
    if (!rst_n) rs_valid <= 1'b0;
    else rs_valid <= ds_valid;
  end

  always_ff @(posedge clk) begin
    if (ds_valid) begin
      rs_n        <= ds_n;
      rs_g        <= ds_g;
      rs_vertical <= ds_vertical;
      rs_chroma   <= ds_chroma;
      rs_p_src    <= ds_p_src;
      rs_p_mb     <= ds_p_mb;
      rs_p_ptr    <= ds_p_ptr;
      rs_q_ptr    <= ds_q_ptr;
      rs_bs       <= ds_bs;
      rs_alpha    <= ds_alpha;
      rs_beta     <= ds_beta;
      rs_tc0      <= ds_tc0;
    end
  end

  // ==========================================================================
  // Filter stages
  // ==========================================================================
  // Slice i of a side is row i of its block: a line for vertical edges, a
  // depth for horizontal edges (p3 first, q0 first).
  function automatic logic [3:0] pos(input logic vertical, input logic p_side,
                                     input logic [1:0] line, input logic [1:0] depth);
    logic [1:0] along;
    along = p_side ? 2'd3 - depth : depth;
    return vertical ? {line, along} : {along, line};
  endfunction

  logic [LINES-1:0][3:0][7:0] line_p;
  logic [LINES-1:0][3:0][7:0] line_q;
  logic [LINES-1:0][4:0]      line_tc0;
  logic [LINES-1:0][2:0][7:0] out_p;
  logic [LINES-1:0][2:0][7:0] out_q;
  logic [LINES-1:0]           out_filtered;

  always_comb begin
    logic [1:0] line;
    for (int k = 0; k < LINES; k++) begin
      line = 2'(int'(rs_g) * LINES + k);
      for (int d = 0; d < 4; d++) begin
        line_p[k][d] = rs_p[pos(rs_vertical, 1'b1, line, 2'(d))];
        line_q[k][d] = rs_q[pos(rs_vertical, 1'b0, line, 2'(d))];
      end
      line_tc0[k] = (rs_bs[k] == 3'd0 || rs_bs[k] == 3'd4) ? 5'd0 : rs_tc0[rs_bs[k][1:0]-2'd1];
    end
  end

  for (genvar k = 0; k < LINES; k++) begin : g_line
    ids_dbf_line u_line (
        .clk     (clk),
        .p       (line_p[k]),
        .q       (line_q[k]),
        .bs      (rs_bs[k]),
        .chroma  (rs_chroma),
        .alpha   (rs_alpha),
        .beta    (rs_beta),
        .tc0     (line_tc0[k]),
        .p_out   (out_p[k]),
        .q_out   (out_q[k]),
        .filtered(out_filtered[k])
    );
  end

  logic                    f1_valid;
  logic [   OP_W-1:0]      f1_n;
  logic [GROUP_W-1:0]      f1_g;
  logic                    f1_vertical;
  logic                    f1_chroma;
  logic [        1:0]      f1_p_src;
  logic                    f1_p_mb;
  logic [        3:0][6:0] f1_p_ptr;
  logic [        3:0][6:0] f1_q_ptr;
  logic [  LINES-1:0][7:0] f1_p3;
  logic [  LINES-1:0][7:0] f1_q3;

  always_ff @(posedge clk) begin
    if (!rst_n) f1_valid <= 1'b0;
    else f1_valid <= rs_valid;
  end

  always_ff @(posedge clk) begin
    if (rs_valid) begin
      f1_n        <= rs_n;
      f1_g        <= rs_g;
      f1_vertical <= rs_vertical;
      f1_chroma   <= rs_chroma;
      f1_p_src    <= rs_p_src;
      f1_p_mb     <= rs_p_mb;
      f1_p_ptr    <= rs_p_ptr;
      f1_q_ptr    <= rs_q_ptr;
      for (int k = 0; k < LINES; k++) begin
        f1_p3[k] <= line_p[k][3];
        f1_q3[k] <= line_q[k][3];
      end
    end
  end

  // ==========================================================================
  // Write-back
  // ==========================================================================
  // Lines of earlier groups wait in registers until the last group of the op
  logic [3:0][2:0][7:0] all_p;
  logic [3:0][2:0][7:0] all_q;
  logic [3:0][7:0]      all_p3;
  logic [3:0][7:0]      all_q3;
  logic [3:0]           all_filtered;
  logic [3:0][2:0][7:0] held_p;
  logic [3:0][2:0][7:0] held_q;
  logic [3:0][7:0]      held_p3;
  logic [3:0][7:0]      held_q3;
  logic [3:0]           held_filtered;

  for (genvar g = 0; g < GROUPS; g++) begin : g_hold
    for (genvar k = 0; k < LINES; k++) begin : g_line
      localparam int unsigned L = g * LINES + k;

      always_ff @(posedge clk) begin
        if (f1_valid && f1_g == GROUP_W'(g)) begin
          held_p[L]        <= out_p[k];
          held_q[L]        <= out_q[k];
          held_p3[L]       <= f1_p3[k];
          held_q3[L]       <= f1_q3[k];
          held_filtered[L] <= out_filtered[k];
        end
      end

      assign all_p[L]        = (f1_g == GROUP_W'(g)) ? out_p[k] : held_p[L];
      assign all_q[L]        = (f1_g == GROUP_W'(g)) ? out_q[k] : held_q[L];
      assign all_p3[L]       = (f1_g == GROUP_W'(g)) ? f1_p3[k] : held_p3[L];
      assign all_q3[L]       = (f1_g == GROUP_W'(g)) ? f1_q3[k] : held_q3[L];
      assign all_filtered[L] = (f1_g == GROUP_W'(g)) ? out_filtered[k] : held_filtered[L];
    end
  end

  // Slice i of a vertical edge is line i, p3 first and q0 first. Slice i of
  // a horizontal edge is the row of depth 3 - i (p) or i (q); the p3 and q3
  // rows never change, and chroma changes the p0 and q0 rows only.
  always_comb begin
    wb_valid  = f1_valid && (f1_g == GROUP_W'(GROUPS - 1));
    wb_p_src  = f1_p_src;
    wb_p_mb   = f1_p_mb;
    wb_p_ptr  = f1_p_ptr;
    wb_q_ptr  = f1_q_ptr;
    wb_p_data = '0;
    wb_q_data = '0;
    wb_p_en   = '0;
    wb_q_en   = '0;
    for (int i = 0; i < 4; i++) begin
      if (f1_vertical) begin
        wb_p_data[i][0] = all_p3[i];
        wb_q_data[i][3] = all_q3[i];
        for (int d = 0; d < 3; d++) begin
          wb_p_data[i][3-d] = all_p[i][d];
          wb_q_data[i][d]   = all_q[i][d];
        end
        wb_p_en[i] = all_filtered[i];
        wb_q_en[i] = all_filtered[i];
      end else begin
        for (int k = 0; k < 4; k++) begin
          if (i > 0) wb_p_data[i][k] = all_p[k][3-i];
          if (i < 3) wb_q_data[i][k] = all_q[k][i];
        end
        wb_p_en[i] = (|all_filtered) && (f1_chroma ? (i == 3) : (i > 0));
        wb_q_en[i] = (|all_filtered) && (f1_chroma ? (i == 0) : (i < 3));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start_mb) begin
      luma_left_done <= 1'b0;
      left_done <= 1'b0;
      luma_top_done <= 1'b0;
      top_done <= 1'b0;
      ops_done <= 1'b0;
    end else if (f1_valid && f1_g == GROUP_W'(GROUPS - 1)) begin
      if (f1_n == OP_LUMA_LEFT_LAST) luma_left_done <= 1'b1;
      if (f1_n == OP_LEFT_LAST) left_done <= 1'b1;
      if (f1_n == op_lt_last) luma_top_done <= 1'b1;
      if (f1_n == op_t_last) top_done <= 1'b1;
      if (f1_n == OP_LAST) ops_done <= 1'b1;
    end
  end
endmodule
