// ============================================================================
// ids_ipr.sv : intra prediction and reconstruction, one 4x4 block a step
// ============================================================================

module ids_ipr
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
          ids_pic_if.user    pic,
          ids_mbinfo_if.dst  info,
          ids_resid_if.dst   resid,
          ids_pred_if.dst    pred,
          ids_recon_if.src   recon,
          ids_spill_if.store spill
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned LS_ROW_W = 256;
  localparam int unsigned LS_WIDTH = 2 * LS_ROW_W;
  localparam int unsigned EDGE_N = 27;
  localparam int unsigned PLANE_W = 20;
  localparam int unsigned SLOPE_W = 14;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_W = MB_ADDR_W + BLK_W + $bits(blk_pix_t);
  localparam int unsigned RES_W = 1 + $bits(blk_res_t);
  localparam int unsigned PRED_W = $bits(blk_pix_t);
  localparam int unsigned SETUP_CYC = 3;
  localparam logic [BLK_W-1:0] LAST_BLK = BLK_W'(23);

  typedef enum logic [2:0] {
    S_IDLE,
    S_RD_RIGHT,
    S_SETUP,
    S_RUN,
    S_DRAIN
  } state_e;

  typedef enum logic [1:0] {
    KIND_INTER,
    KIND_NXN,
    KIND_MB,
    KIND_PCM
  } kind_e;

  // Line store row: luma 0..15, then Cb 0..7 and Cr 0..7
  typedef struct packed {
    logic [1:0][7:0][7:0] chroma;
    logic [15:0][7:0]     luma;
  } ls_row_t;

  // Right-hand samples of both line store rows of one column
  typedef struct packed {
    logic [1:0][7:0] chroma;
    logic [7:0]      luma;
  } ls_end_t;

  logic mbaff;

  assign mbaff = pic.params.mbaff;

  // ==========================================================================
  // Input queues
  // ==========================================================================
  // Two-entry queues keep the ready of either input independent of the other.
  // Block numbers and addresses of both inputs are checked at the ports.
  logic                 resid_q_valid;
  logic                 resid_q_pop;
  logic     [RES_W-1:0] resid_q_data;
  logic                 resid_q_pcm;
  blk_res_t             resid_q_res;
  logic                 pred_q_valid;
  logic                 pred_q_pop;
  blk_pix_t             pred_q_pix;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [      1:0] resid_q_count;
  logic     [      1:0] pred_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ids_fifo #(
      .WIDTH(RES_W),
      .DEPTH(2)
  ) u_resid_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resid.valid),
      .in_ready (resid.ready),
      .in_data  ({resid.pcm, resid.res}),
      .out_valid(resid_q_valid),
      .out_ready(resid_q_pop),
      .out_data (resid_q_data),
      .count    (resid_q_count)
  );

  ids_fifo #(
      .WIDTH(PRED_W),
      .DEPTH(2)
  ) u_pred_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pred.valid),
      .in_ready (pred.ready),
      .in_data  (pred.pix),
      .out_valid(pred_q_valid),
      .out_ready(pred_q_pop),
      .out_data (pred_q_pix),
      .count    (pred_q_count)
  );

  assign {resid_q_pcm, resid_q_res} = resid_q_data;

  // ==========================================================================
  // Macroblock sequence
  // ==========================================================================
  state_e                  state;

  // The record also carries fields for the other back-end units
  /* verilator lint_off UNUSEDSIGNAL */
  mb_info_t                cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [   BLK_W-1:0] blk_idx;
  logic     [         1:0] setup_count;
  logic                    top_arrive;
  logic                    issue;
  logic                    s1_valid;
  logic                    s2_valid;
  logic                    cur_nxn;
  logic                    cur_load;
  logic                    mb_done;
  logic                    pair_first;
  logic                    pair_last;
  logic                    frame_bottom;
  logic                    upper_row;
  logic                    ls_wr_en;
  logic                    ls_rd_en;
  logic     [    MB_X_W:0] ls_rd_col;
  logic     [  MB_Y_W-1:0] ls_rd_pair_row;
  logic                    ls_rd_ready;
  logic                    ls_wr_ready;
  logic                    info_take;
  logic     [LS_WIDTH-1:0] ls_rd_data;
  ls_row_t                 ls_rd_row;
  ls_row_t                 ls_rd_upper;
  ls_row_t                 ls_rd_sel;
  ls_row_t                 ls_wr_row;
  ls_row_t                 ls_wr_upper;

  assign info_take  = (state == S_IDLE) && info.valid && ls_rd_ready;
  assign info.ready = (state == S_IDLE) && ls_rd_ready;
  assign cur_nxn    = (cur.mb_class == MBC_I_NXN);
  assign cur_load   = info.info.intra && (info.info.mb_class != MBC_I_PCM);
  assign mb_done    = (state == S_DRAIN) && !s1_valid && !s2_valid && (ls_wr_ready || !pair_last);

  // MBAFF pair position. A frame bottom macroblock takes its top row from
  // the top macroblock of its own pair, and a top field macroblock takes
  // the upper of the two line store rows.
  assign pair_first   = !mbaff || !cur.bottom;
  assign pair_last    = !mbaff || cur.bottom;
  assign frame_bottom = mbaff && !cur.field && cur.bottom;
  assign upper_row    = mbaff && cur.field && !cur.bottom;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= S_IDLE;
      blk_idx     <= '0;
      setup_count <= '0;
      top_arrive  <= 1'b0;
    end else begin
      top_arrive <= info_take;
      case (state)
        S_IDLE: begin
          blk_idx     <= '0;
          setup_count <= '0;
          if (info_take) state <= cur_load ? S_RD_RIGHT : S_RUN;
        end
        S_RD_RIGHT: if (ls_rd_ready) state <= S_SETUP;
        S_SETUP: begin
          setup_count <= setup_count + 2'd1;
          if (setup_count == 2'(SETUP_CYC - 1)) state <= S_RUN;
        end
        S_RUN: begin
          if (issue) begin
            blk_idx <= blk_idx + 1'b1;
            if (blk_idx == LAST_BLK) state <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (mb_done) state <= S_IDLE;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (info_take) cur <= info.info;
  end

  // ==========================================================================
  // Line store of unfiltered bottom rows
  // ==========================================================================
  // One word per MB column holds the last two picture rows of the pair row
  // above, the lower row in the low half. Progressive pictures use only the
  // lower row. A pair writes its word after its bottom macroblock, so both
  // macroblocks of the pair read the same word. Every macroblock reads its
  // top word, including inter ones, because the top-left samples of the next
  // pair exist only there until this pair overwrites them.
  assign ls_rd_en = info_take || ((state == S_RD_RIGHT) && ls_rd_ready);
  assign ls_wr_en = mb_done && pair_last;
  assign ls_rd_col = (state == S_IDLE) ? (MB_X_W + 1)'(info.info.mb_x) :
      (MB_X_W + 1)'(cur.mb_x) + 1'b1;
  assign ls_rd_pair_row = (state == S_IDLE) ? (mbaff ? (info.info.mb_y >> 1) : info.info.mb_y) :
      (mbaff ? (cur.mb_y >> 1) : cur.mb_y);
  assign ls_rd_row = ls_rd_data[LS_ROW_W-1:0];
  assign ls_rd_upper = ls_rd_data[LS_WIDTH-1:LS_ROW_W];
  assign ls_rd_sel = upper_row ? ls_rd_upper : ls_rd_row;

  ids_line_store #(
      .WIDTH    (LS_WIDTH),
      .SMALL    (SMALL),
      .PAIR_ROWS(1'b1)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .pic_start(pic.start),
      .width    (pic.params.width_mbs),
      .wr_en    (ls_wr_en),
      .wr_col   ((MB_X_W + 1)'(cur.mb_x)),
      .wr_data  ({ls_wr_upper, ls_wr_row}),
      .wr_ready (ls_wr_ready),
      .rd_en    (ls_rd_en),
      .rd_row   (ls_rd_pair_row),
      .rd_col   (ls_rd_col),
      .rd_data  (ls_rd_data),
      .rd_ready (ls_rd_ready),
      .spill    (spill)
  );

  // ==========================================================================
  // Neighbour registers of the current macroblock
  // ==========================================================================
  // Unavailable neighbours read as 128. Left samples keep their own
  // availability per row, because beside an MBAFF pair of one intra and one
  // inter macroblock under constrained intra prediction the rows of one
  // column can differ.
  logic    [15:0][ 7:0]      nb_top;
  logic    [ 7:0][ 7:0]      nb_topright;
  logic    [15:0][ 7:0]      nb_left;
  logic    [15:0]            nb_left_ok;
  logic    [15:0][ 7:0]      nb_left_mb;
  logic                      nb_left_mb_ok;
  logic    [ 7:0]            nb_corner;
  logic    [ 1:0][ 7:0][7:0] nb_top_c;
  logic    [ 1:0][ 7:0][7:0] nb_left_c;
  logic    [ 1:0]            nb_left_c_ok;
  logic    [ 1:0][ 7:0]      nb_corner_c;
  logic    [15:0][ 7:0]      row_buf;
  logic    [15:0][ 7:0]      row_prev_buf;
  logic    [15:0][ 7:0]      col_buf;
  logic    [15:0][ 7:0]      corner_buf;
  logic    [ 1:0][ 7:0][7:0] row_buf_c;
  logic    [ 1:0][ 7:0][7:0] row_prev_buf_c;
  logic    [ 1:0][ 7:0][7:0] col_buf_c;

  // Left pair column in picture rows, and the top macroblock of this pair
  logic    [31:0][ 7:0]      left_col;
  logic    [ 1:0][15:0][7:0] left_col_c;
  logic    [15:0][ 7:0]      pair_col;
  logic    [ 1:0][ 7:0][7:0] pair_col_c;
  ls_row_t                   pair_row;

  // Right-hand samples of the line store word above, this pair's and the
  // left pair's
  ls_end_t [ 1:0]            end_above;
  ls_end_t [ 1:0]            end_corner;
  ls_end_t                   end_sel;

  function automatic ls_end_t row_end(input ls_row_t row);
    ls_end_t value;
    value.luma      = row.luma[15];
    value.chroma[0] = row.chroma[0][7];
    value.chroma[1] = row.chroma[1][7];
    return value;
  endfunction

  always_comb begin
    if (pair_first) end_sel = upper_row ? end_above[1] : end_above[0];
    else end_sel = upper_row ? end_corner[1] : end_corner[0];
  end

  always_ff @(posedge clk) begin
    if (top_arrive && pair_first) begin
      end_corner   <= end_above;
      end_above[0] <= row_end(ls_rd_row);
      end_above[1] <= row_end(ls_rd_upper);
    end
  end

  // Top row and corner
  always_ff @(posedge clk) begin
    if (top_arrive) begin
      if (frame_bottom) begin
        nb_top         <= cur.avail.b ? row_buf : {16{8'd128}};
        nb_top_c       <= cur.avail.b ? row_buf_c : {16{8'd128}};
        nb_corner      <= cur.avail.d ? left_col[15] : 8'd128;
        nb_corner_c[0] <= cur.avail.d ? left_col_c[0][7] : 8'd128;
        nb_corner_c[1] <= cur.avail.d ? left_col_c[1][7] : 8'd128;
      end else begin
        nb_top         <= cur.avail.b ? ls_rd_sel.luma : {16{8'd128}};
        nb_top_c       <= cur.avail.b ? ls_rd_sel.chroma : {16{8'd128}};
        nb_corner      <= cur.avail.d ? end_sel.luma : 8'd128;
        nb_corner_c[0] <= cur.avail.d ? end_sel.chroma[0] : 8'd128;
        nb_corner_c[1] <= cur.avail.d ? end_sel.chroma[1] : 8'd128;
      end
    end
    if (state == S_SETUP && setup_count == '0) nb_topright <= ls_rd_sel.luma[7:0];
  end

  // Left column. Row y of a field macroblock is picture row 2y of the pair,
  // plus one in the bottom field. A left field pair holds its even picture
  // rows in its top macroblock, a left frame pair its upper 16 rows.
  always_ff @(posedge clk) begin
    logic [ 4:0] row;
    logic [ 3:0] row_c;
    logic [15:0] row_ok;
    logic [ 7:0] row_ok_c;
    logic [ 1:0] half_ok;
    logic        field;
    logic        bottom;
    if (top_arrive) begin
      field  = mbaff && cur.field;
      bottom = mbaff && cur.bottom;
      for (int y = 0; y < 16; y++) begin
        row       = field ? {4'(y), bottom} : {bottom, 4'(y)};
        row_ok[y] = (cur.avail.a_field ? row[0] : row[4]) ? cur.avail.a_bot : cur.avail.a_top;
        nb_left[y] <= left_col[row];
      end
      for (int y = 0; y < 8; y++) begin
        row_c = field ? {3'(y), bottom} : {bottom, 3'(y)};
        row_ok_c[y] = (cur.avail.a_field ? row_c[0] : row_c[3]) ? cur.avail.a_bot : cur.avail.a_top;
      end
      half_ok = {&row_ok_c[7:4], &row_ok_c[3:0]};
      for (int y = 0; y < 8; y++) begin
        row_c = field ? {3'(y), bottom} : {bottom, 3'(y)};
        for (int c = 0; c < 2; c++) begin
          nb_left_c[c][y] <= half_ok[y/4] ? left_col_c[c][row_c] : 8'd128;
        end
      end
      nb_left_ok    <= row_ok;
      nb_left_mb_ok <= &row_ok;
      nb_left_c_ok  <= half_ok;
    end
  end

  assign nb_left_mb = nb_left_mb_ok ? nb_left : {16{8'd128}};

  // Pair column and rows, written once the macroblock has drained
  always_ff @(posedge clk) begin
    if (mb_done) begin
      if (!pair_last) begin
        pair_col        <= col_buf;
        pair_col_c      <= col_buf_c;
        pair_row.luma   <= row_buf;
        pair_row.chroma <= row_buf_c;
      end else begin
        for (int y = 0; y < 16; y++) begin
          if (mbaff && cur.field) begin
            left_col[2*y]   <= pair_col[y];
            left_col[2*y+1] <= col_buf[y];
          end else begin
            left_col[y]    <= mbaff ? pair_col[y] : col_buf[y];
            left_col[16+y] <= col_buf[y];
          end
        end
        for (int c = 0; c < 2; c++) begin
          for (int y = 0; y < 8; y++) begin
            if (mbaff && cur.field) begin
              left_col_c[c][2*y]   <= pair_col_c[c][y];
              left_col_c[c][2*y+1] <= col_buf_c[c][y];
            end else begin
              left_col_c[c][y]   <= mbaff ? pair_col_c[c][y] : col_buf_c[c][y];
              left_col_c[c][8+y] <= col_buf_c[c][y];
            end
          end
        end
      end
    end
  end

  // A field pair's upper row is the last row of its top macroblock, a frame
  // pair's the second last row of its bottom macroblock.
  always_comb begin
    ls_wr_row.luma   = row_buf;
    ls_wr_row.chroma = row_buf_c;
    if (mbaff && cur.field) begin
      ls_wr_upper = pair_row;
    end else begin
      ls_wr_upper.luma   = row_prev_buf;
      ls_wr_upper.chroma = row_prev_buf_c;
    end
  end

  // ==========================================================================
  // DC and plane parameters
  // ==========================================================================
  logic [7:0]                   dc16;
  logic [1:0][        3:0][7:0] dc_c;
  logic [2:0][PLANE_W-1:0]      plane_base;
  logic [2:0][SLOPE_W-1:0]      plane_b;
  logic [2:0][SLOPE_W-1:0]      plane_c;
  logic [2:0][PLANE_W-1:0]      plane_b3;
  logic [2:0][PLANE_W-1:0]      plane_c3;
  logic [2:0][PLANE_W-1:0]      plane_b12;
  logic [2:0][PLANE_W-1:0]      plane_c12;

  ids_ipr_setup u_setup (
      .clk        (clk),
      .avail_a    (nb_left_mb_ok),
      .avail_a_c  (nb_left_c_ok),
      .avail_b    (cur.avail.b),
      .nb_top     (nb_top),
      .nb_left    (nb_left_mb),
      .nb_corner  (nb_corner),
      .nb_top_c   (nb_top_c),
      .nb_left_c  (nb_left_c),
      .nb_corner_c(nb_corner_c),
      .dc16       (dc16),
      .dc_c       (dc_c),
      .plane_base (plane_base),
      .plane_b    (plane_b),
      .plane_c    (plane_c),
      .plane_b3   (plane_b3),
      .plane_c3   (plane_c3),
      .plane_b12  (plane_b12),
      .plane_c12  (plane_c12)
  );

  // ==========================================================================
  // Stage 0: issue, gather
  // ==========================================================================
  logic                      need_resid;
  logic                      need_pred;
  logic                      blk_luma;
  logic                      blk_nxn;
  logic                      size8;
  logic                      edge_load;
  logic                      dep_wait;
  logic                      credit_ok;
  logic [OUT_CNT_W-1:0]      out_count;
  logic [   EDGE_N-1:0][7:0] gather_edge;
  logic                      gather_top;
  logic                      gather_left;
  logic [          1:0]      plane_sel;
  logic [          1:0]      pbx;
  logic [          1:0]      pby;
  logic [  PLANE_W-1:0]      term_x;
  logic [  PLANE_W-1:0]      term_y;

  assign need_resid = cur.resid;
  assign need_pred = !cur.intra;
  assign blk_luma = !blk_idx[4];
  assign blk_nxn = cur_nxn && blk_luma;
  assign size8 = cur.transform_8x8;
  assign edge_load = blk_nxn && (!size8 || blk_idx[1:0] == 2'd0);

  // A new 4x4 block or 8x8 quadrant waits for the reconstruction of the one
  // before it, which is three cycles of recursion.
  assign dep_wait = edge_load && (s1_valid || s2_valid);
  assign credit_ok  = (OUT_CNT_W'(s1_valid) + OUT_CNT_W'(s2_valid) + out_count) < OUT_CNT_W'(OUT_DEPTH);
  assign issue      = (state == S_RUN) && (!need_resid || resid_q_valid) &&
      (!need_pred || pred_q_valid) && credit_ok && !dep_wait;
  assign resid_q_pop = issue && need_resid;
  assign pred_q_pop = issue && need_pred;

  ids_ipr_gather u_gather (
      .size8      (size8),
      .blk        (blk_idx[3:0]),
      .avail_a    (nb_left_ok),
      .avail_b    (cur.avail.b),
      .avail_c    (cur.avail.c),
      .avail_d    (cur.avail.d),
      .nb_top     (nb_top),
      .nb_topright(nb_topright),
      .nb_left    (nb_left),
      .nb_corner  (nb_corner),
      .row_buf    (row_buf),
      .col_buf    (col_buf),
      .corner_buf (corner_buf),
      .edge_pix   (gather_edge),
      .top_avail  (gather_top),
      .left_avail (gather_left)
  );

  // Plane origin of the block
  assign plane_sel = blk_luma ? 2'd0 : (blk_idx[2] ? 2'd2 : 2'd1);
  assign pbx       = blk_luma ? {blk_idx[2], blk_idx[0]} : {1'b0, blk_idx[0]};
  assign pby       = blk_luma ? {blk_idx[3], blk_idx[1]} : {1'b0, blk_idx[1]};

  always_comb begin
    logic [PLANE_W-1:0] b4;
    logic [PLANE_W-1:0] c4;
    b4 = PLANE_W'(signed'(plane_b[plane_sel])) <<< 2;
    c4 = PLANE_W'(signed'(plane_c[plane_sel])) <<< 2;
    case (pbx)
      2'd0:    term_x = '0;
      2'd1:    term_x = b4;
      2'd2:    term_x = b4 << 1;
      default: term_x = plane_b12[plane_sel];
    endcase
    case (pby)
      2'd0:    term_y = '0;
      2'd1:    term_y = c4;
      2'd2:    term_y = c4 << 1;
      default: term_y = plane_c12[plane_sel];
    endcase
  end

  // ==========================================================================
  // Stage 1: prediction
  // ==========================================================================
  kind_e                       s1_kind;
  logic     [  BLK_W-1:0]      s1_blk;
  blk_res_t                    s1_res;
  blk_pix_t                    s1_pix;
  logic     [PLANE_W-1:0]      s1_plane_start;
  logic     [ EDGE_N-1:0][7:0] edge_pix;
  logic                        edge_top;
  logic                        edge_left;
  blk_pix_t                    nxn_pred;
  blk_pix_t                    mb_pred;
  logic     [        1:0]      s1_plane_sel;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_blk         <= blk_idx;
      s1_res         <= need_resid ? resid_q_res : '0;
      s1_pix         <= pred_q_pix;
      s1_plane_start <= plane_base[plane_sel] + term_x + term_y;
      s1_plane_sel   <= plane_sel;
      if (need_resid && resid_q_pcm) s1_kind <= KIND_PCM;
      else if (need_pred) s1_kind <= KIND_INTER;
      else if (blk_nxn) s1_kind <= KIND_NXN;
      else s1_kind <= KIND_MB;
    end
    if (issue && edge_load) begin
      edge_pix  <= gather_edge;
      edge_top  <= gather_top;
      edge_left <= gather_left;
    end
  end

  ids_ipr_nxn u_nxn (
      .edge_pix  (edge_pix),
      .size8     (size8),
      .mode      (cur.intra_mode[size8?{s1_blk[3:2], 2'b00} : s1_blk[3:0]]),
      .sub_blk   (s1_blk[1:0]),
      .top_avail (edge_top),
      .left_avail(edge_left),
      .pred      (nxn_pred)
  );

  ids_ipr_mbpred u_mbpred (
      .blk        (s1_blk),
      .i16_mode   (cur.i16_mode),
      .chroma_mode(cur.chroma_mode),
      .nb_top     (nb_top),
      .nb_left    (nb_left_mb),
      .nb_top_c   (nb_top_c),
      .nb_left_c  (nb_left_c),
      .dc16       (dc16),
      .dc_c       (dc_c),
      .plane_start(s1_plane_start),
      .plane_b    (plane_b[s1_plane_sel]),
      .plane_c    (plane_c[s1_plane_sel]),
      .plane_b3   (plane_b3[s1_plane_sel]),
      .plane_c3   (plane_c3[s1_plane_sel]),
      .pred       (mb_pred)
  );

  // ==========================================================================
  // Stage 2: reconstruction
  // ==========================================================================
  logic                 s2_pcm;
  logic     [BLK_W-1:0] s2_blk;
  blk_res_t             s2_res;
  blk_pix_t             s2_pred;
  blk_pix_t             recon_pix;

  // The issue credit rules out a push into a full queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_blk <= s1_blk;
      s2_res <= s1_res;
      s2_pcm <= (s1_kind == KIND_PCM);
      case (s1_kind)
        KIND_INTER: s2_pred <= s1_pix;
        KIND_NXN:   s2_pred <= nxn_pred;
        KIND_MB:    s2_pred <= mb_pred;
        default:    s2_pred <= '0;
      endcase
    end
  end

  always_comb begin
    logic signed [RESID_W:0] sum;
    for (int k = 0; k < 16; k++) begin
      sum = (RESID_W + 1)'(signed'(s2_res[k])) + (RESID_W + 1)'(s2_pred[k]);
      if (s2_pcm) recon_pix[k] = s2_res[k][7:0];
      else if (sum < 0) recon_pix[k] = 8'd0;
      else if (sum > 255) recon_pix[k] = 8'd255;
      else recon_pix[k] = sum[7:0];
    end
  end

  // Neighbour buffers of the current macroblock
  always_ff @(posedge clk) begin
    logic [1:0] bx;
    logic [1:0] by;
    logic       comp;
    if (s2_valid) begin
      if (!s2_blk[4]) begin
        bx = {s2_blk[2], s2_blk[0]};
        by = {s2_blk[3], s2_blk[1]};
        for (int i = 0; i < 4; i++) begin
          row_buf[4'({bx, 2'(i)})]      <= recon_pix[12+i];
          row_prev_buf[4'({bx, 2'(i)})] <= recon_pix[8+i];
          col_buf[4'({by, 2'(i)})]      <= recon_pix[4*i+3];
        end
        corner_buf[{by, bx}] <= recon_pix[15];
      end else begin
        comp = s2_blk[2];
        for (int i = 0; i < 4; i++) begin
          row_buf_c[comp][3'({s2_blk[0], 2'(i)})]      <= recon_pix[12+i];
          row_prev_buf_c[comp][3'({s2_blk[0], 2'(i)})] <= recon_pix[8+i];
          col_buf_c[comp][3'({s2_blk[1], 2'(i)})]      <= recon_pix[4*i+3];
        end
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  logic [OUT_W-1:0] out_data;

  ids_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid),
      .in_ready (out_ready),
      .in_data  ({cur.mb_addr, s2_blk, recon_pix}),
      .out_valid(recon.valid),
      .out_ready(recon.ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {recon.mb_addr, recon.blk, recon.pix} = out_data;

endmodule
