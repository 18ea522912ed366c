// ============================================================================
// ids_ipr.sv : intra prediction and reconstruction, one 4x4 block a step
// ============================================================================

module ids_ipr
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
          ids_pic_if.user   pic,
          ids_mbinfo_if.dst info,
          ids_resid_if.dst  resid,
          ids_pred_if.dst   pred,
          ids_recon_if.src  recon
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned LS_COLS = line_store_mbs(SMALL);
  localparam int unsigned LS_COL_W = $clog2(LS_COLS);
  localparam int unsigned LS_DEPTH = 2 * LS_COLS;
  localparam int unsigned LS_ADDR_W = LS_COL_W + 1;
  localparam int unsigned LS_WIDTH = 256;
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

  // The picture context is not needed for frame pictures
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_pic;
  assign unused_pic = pic.active;
  /* verilator lint_on UNUSEDSIGNAL */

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
  state_e                   state;

  // The record also carries fields for the other back-end units
  /* verilator lint_off UNUSEDSIGNAL */
  mb_info_t                 cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    BLK_W-1:0] blk_idx;
  logic     [          1:0] setup_count;
  logic                     top_arrive;
  logic                     issue;
  logic                     s1_valid;
  logic                     s2_valid;
  logic                     cur_nxn;
  logic                     cur_load;
  logic                     ls_wr_en;
  logic                     ls_rd_en;
  logic     [LS_ADDR_W-1:0] ls_rd_addr;
  logic     [ LS_WIDTH-1:0] ls_rd_data;
  logic     [ LS_WIDTH-1:0] ls_wr_data;
  logic     [ LS_COL_W-1:0] cur_col;

  assign info.ready = (state == S_IDLE);
  assign cur_nxn    = (cur.mb_class == MBC_I_NXN);
  assign cur_load   = info.info.intra && (info.info.mb_class != MBC_I_PCM);
  assign cur_col    = cur.mb_x[LS_COL_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= S_IDLE;
      blk_idx     <= '0;
      setup_count <= '0;
      top_arrive  <= 1'b0;
    end else begin
      top_arrive <= (state == S_IDLE) && info.valid;
      case (state)
        S_IDLE: begin
          blk_idx     <= '0;
          setup_count <= '0;
          if (info.valid) state <= cur_load ? S_RD_RIGHT : S_RUN;
        end
        S_RD_RIGHT: state <= S_SETUP;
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
          if (!s1_valid && !s2_valid) state <= S_IDLE;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_IDLE && info.valid) cur <= info.info;
  end

  // ==========================================================================
  // Line store of unfiltered bottom rows
  // ==========================================================================
  // One word per MB column: luma bytes 0..15, then Cb 0..7 and Cr 0..7. The
  // upper half of the array holds the second row of MBAFF pair rows. Every
  // macroblock reads its top word, including inter ones, because the
  // top-left sample of the next macroblock exists only there until this
  // macroblock overwrites it.
  assign ls_rd_en = ((state == S_IDLE) && info.valid) || (state == S_RD_RIGHT);
  assign ls_wr_en = (state == S_DRAIN) && !s1_valid && !s2_valid;
  assign ls_rd_addr = (state == S_IDLE) ? {1'b0, info.info.mb_x[LS_COL_W-1:0]} : {1'b0, cur_col + 1'b1};

  ids_ram_1r1w #(
      .WIDTH(LS_WIDTH),
      .DEPTH(LS_DEPTH)
  ) u_line (
      .clk    (clk),
      .wr_en  (ls_wr_en),
      .wr_addr({1'b0, cur_col}),
      .wr_data(ls_wr_data),
      .rd_en  (ls_rd_en),
      .rd_addr(ls_rd_addr),
      .rd_data(ls_rd_data)
  );

  // ==========================================================================
  // Neighbour registers of the current macroblock
  // ==========================================================================
  logic [15:0][7:0]      nb_top;
  logic [ 7:0][7:0]      nb_topright;
  logic [15:0][7:0]      nb_left;
  logic [ 7:0]           nb_corner;
  logic [ 1:0][7:0][7:0] nb_top_c;
  logic [ 1:0][7:0][7:0] nb_left_c;
  logic [ 1:0][7:0]      nb_corner_c;
  logic [15:0][7:0]      row_buf;
  logic [15:0][7:0]      col_buf;
  logic [15:0][7:0]      corner_buf;
  logic [ 1:0][7:0][7:0] row_buf_c;
  logic [ 1:0][7:0][7:0] col_buf_c;

  always_ff @(posedge clk) begin
    if (state == S_IDLE && info.valid) begin
      nb_left   <= col_buf;
      nb_left_c <= col_buf_c;
    end
    if (top_arrive) begin
      nb_corner      <= nb_top[15];
      nb_corner_c[0] <= nb_top_c[0][7];
      nb_corner_c[1] <= nb_top_c[1][7];
      nb_top         <= ls_rd_data[127:0];
      nb_top_c[0]    <= ls_rd_data[191:128];
      nb_top_c[1]    <= ls_rd_data[255:192];
    end
    if (state == S_SETUP && setup_count == '0) nb_topright <= ls_rd_data[63:0];
  end

  assign ls_wr_data = {row_buf_c[1], row_buf_c[0], row_buf};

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
      .avail_a    (cur.avail.a_top),
      .avail_b    (cur.avail.b),
      .nb_top     (nb_top),
      .nb_left    (nb_left),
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
      .avail_a    (cur.avail.a_top),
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
      .nb_left    (nb_left),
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
          row_buf[4'({bx, 2'(i)})] <= recon_pix[12+i];
          col_buf[4'({by, 2'(i)})] <= recon_pix[4*i+3];
        end
        corner_buf[{by, bx}] <= recon_pix[15];
      end else begin
        comp = s2_blk[2];
        for (int i = 0; i < 4; i++) begin
          row_buf_c[comp][3'({s2_blk[0], 2'(i)})] <= recon_pix[12+i];
          col_buf_c[comp][3'({s2_blk[1], 2'(i)})] <= recon_pix[4*i+3];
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
