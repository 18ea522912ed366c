// ============================================================================
// ids_mbp_nbr.sv : motion and intra mode neighbour store
// ============================================================================

module ids_mbp_nbr
  import ids_pkg::*;
  import ids_mbp_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pic_start,
    input  logic              [     MB_X_W:0] width,
    input  logic                              constrained_intra,
    input  logic                              load_valid,
    input  logic              [   MB_X_W-1:0] mb_x,
    input  logic              [   MB_Y_W-1:0] pair_y,
    input  logic              [MB_ADDR_W-1:0] mb_addr,
    input  logic              [MB_ADDR_W-1:0] first_mb,
    input  logic                              mbaff,
    input  logic                              cur_field,
    input  logic                              cur_bot,
    output logic                              load_ready,
    output nbr_t                              nbr,
    input  logic                              commit,
    input  nbm_t                              commit_bottom,
    input  nbm_t                              commit_right,
           ids_spill_if.store                 spill
);

  localparam int unsigned NBM_W = $bits(nbm_t);

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_LEFT,
    FILL_ABOVE,
    FILL_RIGHT
  } fill_e;

  typedef enum logic [1:0] {
    CAP_NONE,
    CAP_LEFT,
    CAP_ABOVE,
    CAP_RIGHT
  } cap_e;

  // ==========================================================================
  // Line buffer and window over the pair row above
  // ==========================================================================
  fill_e              fill;
  cap_e               cap;
  nbm_t  [       1:0] win_left;
  nbm_t  [       1:0] win_above;
  nbm_t  [       1:0] win_right;
  logic               win_valid;
  logic  [MB_X_W-1:0] win_x;
  logic  [MB_Y_W-1:0] win_y;
  nbm_t  [       1:0] line_rd;
  logic               line_rd_en;
  logic  [  MB_X_W:0] line_rd_x;
  logic  [MB_Y_W-1:0] line_rd_row;
  logic               line_rd_in;
  logic               line_rd_ready;
  logic               line_wr;
  logic               line_wr_ready;
  nbm_t  [       1:0] line_wr_data;
  nbm_t  [       1:0] left_q;
  nbm_t               top_bottom_q;
  nbm_t               top_right_q;
  logic               pair_done;
  logic               win_match;
  nbm_t  [       1:0] line_value;

  // A load is taken only with room to spill its pair, because the commit
  // that writes the pair cannot wait.
  assign pair_done    = commit && (!mbaff || cur_bot);
  assign line_wr      = pair_done;
  assign line_wr_data = mbaff ? {commit_bottom, top_bottom_q} : {commit_bottom, commit_bottom};
  assign win_match    = win_valid && (win_x == mb_x) && (win_y == pair_y);
  assign load_ready   = load_valid && win_match && (fill == FILL_IDLE) && line_wr_ready;

  ids_line_store #(
      .WIDTH    (2 * NBM_W),
      .SMALL    (SMALL),
      .PAIR_ROWS(1'b1)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .pic_start(pic_start),
      .width    (width),
      .wr_en    (line_wr),
      .wr_col   ((MB_X_W + 1)'(mb_x)),
      .wr_data  (line_wr_data),
      .wr_ready (line_wr_ready),
      .rd_en    (line_rd_en),
      .rd_row   (line_rd_row),
      .rd_col   (line_rd_x),
      .rd_data  (line_rd),
      .rd_ready (line_rd_ready),
      .spill    (spill)
  );

  // Window columns are win_x - 1, win_x and win_x + 1 of the pair row above.
  // The first read of a shift or a refill goes out in the cycle of the
  // commit or the load, as the columns follow from mb_x; a read the store
  // is not ready for waits in the state of its column.
  logic start_shift;
  logic start_fill;

  assign start_shift = (fill == FILL_IDLE) && pair_done && ((MB_X_W + 1)'(mb_x) + 1'b1 < width);
  assign start_fill = (fill == FILL_IDLE) && !pair_done && load_valid && !win_match &&
      (cap == CAP_NONE);

  always_comb begin
    line_rd_x   = (MB_X_W + 1)'(win_x) + 1'b1;
    line_rd_row = win_y;
    if (start_shift) begin
      line_rd_x   = (MB_X_W + 1)'(mb_x) + (MB_X_W + 1)'(2);
      line_rd_row = pair_y;
    end else if (start_fill) begin
      line_rd_x   = (MB_X_W + 1)'(mb_x) - 1'b1;
      line_rd_row = pair_y;
    end else if (fill == FILL_LEFT) begin
      line_rd_x = (MB_X_W + 1)'(win_x) - 1'b1;
    end else if (fill == FILL_ABOVE) begin
      line_rd_x = (MB_X_W + 1)'(win_x);
    end
  end

  assign line_rd_en = (start_shift || start_fill || (fill != FILL_IDLE)) && line_rd_ready;

  // Columns outside the picture read as nothing; availability masks them.
  assign line_value = line_rd_in ? line_rd : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      cap        <= CAP_NONE;
      line_rd_in <= 1'b0;
    end else begin
      line_rd_in <= line_rd_x < width;
      if (!line_rd_en) cap <= CAP_NONE;
      else if (start_shift) cap <= CAP_RIGHT;
      else if (start_fill) cap <= CAP_LEFT;
      else cap <= cap_e'(fill);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill      <= FILL_IDLE;
      win_valid <= 1'b0;
      win_x     <= '0;
      win_y     <= '0;
      win_left  <= '0;
      win_above <= '0;
      win_right <= '0;
    end else if (pic_start) begin
      fill      <= FILL_IDLE;
      win_valid <= 1'b0;
    end else begin
      case (cap)
        CAP_LEFT:  win_left <= line_value;
        CAP_ABOVE: win_above <= line_value;
        CAP_RIGHT: begin
          win_right <= line_value;
          win_valid <= 1'b1;
        end
        default:   ;
      endcase

      case (fill)
        FILL_IDLE: begin
          if (pair_done) begin
            win_left  <= win_above;
            win_above <= win_right;
            win_x     <= mb_x + 1'b1;
            win_valid <= 1'b0;
            if (start_shift && !line_rd_en) fill <= FILL_RIGHT;
          end else if (start_fill) begin
            win_x     <= mb_x;
            win_y     <= pair_y;
            win_valid <= 1'b0;
            fill      <= line_rd_en ? FILL_ABOVE : FILL_LEFT;
          end
        end
        FILL_LEFT: if (line_rd_en) fill <= FILL_ABOVE;
        FILL_ABOVE: if (line_rd_en) fill <= FILL_RIGHT;
        FILL_RIGHT: if (line_rd_en) fill <= FILL_IDLE;
        default: fill <= FILL_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Left pair and current top macroblock
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q       <= '0;
      top_bottom_q <= '0;
      top_right_q  <= '0;
    end else if (commit) begin
      if (!mbaff) begin
        left_q <= {commit_right, commit_right};
      end else if (!cur_bot) begin
        top_bottom_q <= commit_bottom;
        top_right_q  <= commit_right;
      end else begin
        left_q <= {commit_right, top_right_q};
      end
    end
  end

  // ==========================================================================
  // Availability
  // ==========================================================================
  logic [MB_ADDR_W-1:0] cur_pair;
  logic [MB_ADDR_W-1:0] first_pair;
  logic [MB_ADDR_W-1:0] above_pair;
  logic                 a_ok;
  logic                 b_ok;
  logic                 c_ok;
  logic                 d_ok;

  assign cur_pair = mbaff ? (mb_addr >> 1) : mb_addr;
  assign first_pair = mbaff ? (first_mb >> 1) : first_mb;
  assign above_pair = cur_pair - MB_ADDR_W'(width);
  assign a_ok = (mb_x != '0) && (cur_pair - 1'b1 >= first_pair);
  assign b_ok = (pair_y != '0) && (above_pair >= first_pair);
  assign c_ok = (pair_y != '0) && ((MB_X_W + 1)'(mb_x) + 1'b1 < width) &&
      (above_pair + 1'b1 >= first_pair);
  assign d_ok = (pair_y != '0) && (mb_x != '0) && (above_pair - 1'b1 >= first_pair);

  // ==========================================================================
  // Neighbour values
  // ==========================================================================
  function automatic mot_t scale(input mot_t value, input logic cur_fld, input logic nb_fld);
    mot_t result;
    result = value;
    if (value.ref_idx >= 0) begin
      if (!cur_fld && nb_fld) begin
        result.ref_idx = value.ref_idx >>> 1;
        result.mv[1]   = value.mv[1] << 1;
      end else if (cur_fld && !nb_fld) begin
        result.ref_idx = value.ref_idx <<< 1;
        result.mv[1]   = MV_W'(($signed(value.mv[1]) + $signed(MV_W'(value.mv[1][MV_W-1]))) >>> 1);
      end
    end
    return result;
  endfunction

  // Only the motion of the entry is read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mot_t pick(input nbm_t entry, input int list, input logic [1:0] pos,
                                input logic ok, input logic mbaff_on, input logic cur_fld);
    mot_t value;
    if (!ok) begin
      value.ref_idx = REF_NA;
      value.mv      = '0;
    end else begin
      value = scale(entry.mot[list][pos], mbaff_on && cur_fld, mbaff_on && entry.field);
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    // Not every field of each selection is needed.
    /* verilator lint_off UNUSEDSIGNAL */
    nsel_t sel;
    nsel_t sel_b;
    nsel_t sel_c;
    nsel_t sel_d;
    /* verilator lint_on UNUSEDSIGNAL */
    nbm_t  entry;
    nbm_t  entry_b;
    logic  ok_b;
    logic  left_field;
    logic  cf;

    nbr        = '0;
    cf         = mbaff && cur_field;
    left_field = left_q[0].field;

    // Left column and the left of rows 4r - 1
    for (int r = 0; r < 4; r++) begin
      sel   = map_nb(mbaff, cur_field, cur_bot, left_field, 6'(4 * r), 1'b0);
      entry = left_q[sel.bot];
      for (int l = 0; l < 2; l++) nbr.a[l][r] = pick(entry, l, sel.row, a_ok, mbaff, cf);
      nbr.a_dc[r]   = !a_ok || (constrained_intra && !entry.intra);
      nbr.a_mode[r] = entry.i_nxn ? entry.imode[sel.row] : 4'd2;
      if (r > 0) begin
        sel   = map_nb(mbaff, cur_field, cur_bot, left_field, 6'(4 * r - 1), 1'b0);
        entry = left_q[sel.bot];
        for (int l = 0; l < 2; l++) nbr.dl[l][r] = pick(entry, l, sel.row, a_ok, mbaff, cf);
      end
    end

    // Above: the pair above, or the top macroblock of the current frame pair
    sel_b = map_nb(mbaff, cur_field, cur_bot, win_above[0].field, -6'sd1, 1'b0);
    if (sel_b.above) begin
      entry_b = win_above[sel_b.bot];
      ok_b    = b_ok;
    end else begin
      entry_b = top_bottom_q;
      ok_b    = 1'b1;
    end
    for (int x = 0; x < 4; x++) begin
      for (int l = 0; l < 2; l++) nbr.b[l][x] = pick(entry_b, l, 2'(x), ok_b, mbaff, cf);
      nbr.b_mode[x] = entry_b.i_nxn ? entry_b.imode[x] : 4'd2;
    end
    nbr.b_dc = !ok_b || (constrained_intra && !entry_b.intra);

    // Above right
    sel_c = map_nb(mbaff, cur_field, cur_bot, win_right[0].field, -6'sd1, 1'b0);
    entry = win_right[sel_c.bot];
    for (int l = 0; l < 2; l++) begin
      nbr.c[l] = pick(entry, l, 2'd0, c_ok && sel_c.above, mbaff, cf);
    end
    nbr.avail.c = c_ok && sel_c.above && (!constrained_intra || entry.intra);

    // Above left, or the left pair for a bottom frame macroblock
    sel_d = map_nb(mbaff, cur_field, cur_bot, win_left[0].field, -6'sd1, 1'b0);
    if (sel_d.above) begin
      entry = win_left[sel_d.bot];
      for (int l = 0; l < 2; l++) nbr.d[l] = pick(entry, l, 2'd3, d_ok, mbaff, cf);
      nbr.avail.d = d_ok && (!constrained_intra || entry.intra);
    end else begin
      sel_d = map_nb(mbaff, cur_field, cur_bot, left_field, -6'sd1, 1'b0);
      entry = left_q[sel_d.bot];
      for (int l = 0; l < 2; l++) nbr.d[l] = pick(entry, l, sel_d.row, a_ok, mbaff, cf);
      nbr.avail.d = a_ok && (!constrained_intra || entry.intra);
    end

    // Intra availability
    nbr.avail.a_top   = a_ok && (!constrained_intra || left_q[0].intra);
    nbr.avail.a_bot   = a_ok && (!constrained_intra || left_q[1].intra);
    nbr.avail.b       = ok_b && (!constrained_intra || entry_b.intra);
    nbr.avail.a_field = mbaff && a_ok && left_field;
    nbr.avail.b_field = mbaff && b_ok && win_above[0].field;
  end

endmodule
