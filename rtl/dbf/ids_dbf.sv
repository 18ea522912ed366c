// ============================================================================
// ids_dbf.sv : deblocking filter with adjacent memory and write-back rows
// ============================================================================

// A macroblock is filtered in its own block buffer, with the previous
// macroblock held in the left buffer and the bottom rows of the macroblock
// above in the top buffer. Edge segments of four lines pass through one
// pipeline in a fixed order: luma vertical, chroma vertical, luma horizontal,
// chroma horizontal. Consecutive segments that share samples are at least
// four cycles apart, which covers the three-cycle read-to-write latency, so
// the pipeline needs no hazard check.
module ids_dbf
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
          ids_pic_if.user    pic,
          ids_dbfinfo_if.dst info,
          ids_recon_if.dst   recon,
          ids_pix_if.src     pix,
          ids_spill_if.store spill
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned LINES = dbf_segments(SMALL);
  localparam int unsigned GROUPS = 4 / LINES;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned NUM_OPS = 48;
  localparam int unsigned OP_W = 6;
  localparam int unsigned NUM_BLKS = 24;
  localparam int unsigned TOP_BLKS = 8;
  localparam int unsigned SEG_W = 1 + MB_X_W + 12 + 128 + 1;
  localparam logic [OP_W-1:0] OP_LUMA_V0 = OP_W'(3);
  localparam logic [OP_W-1:0] OP_CHROMA_V0 = OP_W'(19);
  localparam logic [OP_W-1:0] OP_LAST_T = OP_W'(43);
  localparam logic [OP_W-1:0] OP_LAST = OP_W'(NUM_OPS - 1);

  typedef logic [15:0][7:0] blk_t;

  // Parameters of the four blocks along one macroblock edge
  typedef struct packed {
    logic                           intra;
    logic [5:0]                     qp_y;
    logic [SLICE_NUM_W-1:0]         slice_num;
    logic [3:0]                     coded;
    ref_id_t [1:0][1:0]             ref_id;     // [list][half]
    logic [1:0][3:0][1:0][MV_W-1:0] mv;         // [list][block][y, x]
  } edge_par_t;

  localparam int unsigned PAR_W = $bits(edge_par_t);
  localparam int unsigned LS_W = PAR_W + 256 + 512;

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_FLUSH
  } state_e;

  typedef enum logic [2:0] {
    EM_WAIT,
    EM_LEFT,
    EM_TOP_WAIT,
    EM_TOP,
    EM_DONE
  } emit_e;

  typedef enum logic [1:0] {
    SRC_CUR,
    SRC_LEFT,
    SRC_TOP
  } src_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [4:0] luma_blk(input logic [1:0] bx, input logic [1:0] by);
    return {1'b0, by[1], bx[1], by[0], bx[0]};
  endfunction

  function automatic logic blk_coded(input logic [15:0] nonzero, input logic t8x8,
                                     input logic [3:0] blk);
    if (t8x8) return |nonzero[{blk[3:2], 2'b00}+:4];
    return nonzero[blk];
  endfunction

  // Blocks 5, 7, 13, 15 (right column) or 10, 11, 14, 15 (bottom row)
  function automatic edge_par_t edge_of(
      input logic intra, input logic [5:0] qp_y, input logic [SLICE_NUM_W-1:0] slice_num,
      input logic [15:0] nonzero, input logic t8x8, input ref_id_t [1:0][3:0] ref_id,
      input logic [1:0][15:0][1:0][MV_W-1:0] mv, input logic bottom);
    edge_par_t       e;
    logic      [3:0] blk;
    int              quadrant;
    e.intra     = intra;
    e.qp_y      = qp_y;
    e.slice_num = slice_num;
    for (int s = 0; s < 4; s++) begin
      blk        = 4'(bottom ? luma_blk(2'(s), 2'd3) : luma_blk(2'd3, 2'(s)));
      e.coded[s] = blk_coded(nonzero, t8x8, blk);
      for (int l = 0; l < 2; l++) e.mv[l][s] = mv[l][blk];
    end
    for (int h = 0; h < 2; h++) begin
      quadrant = bottom ? 2 + h : 1 + 2 * h;
      for (int l = 0; l < 2; l++) e.ref_id[l][h] = ref_id[l][quadrant];
    end
    return e;
  endfunction

  // ==========================================================================
  // Reception
  // ==========================================================================
  // Two buffer slots of reconstructed blocks, so the next macroblock arrives
  // while the current one is filtered.
  state_e          state;
  dbf_info_t       rx_info;
  logic            rx_info_valid;
  logic      [1:0] slot_full;
  logic            wr_slot;
  logic            rd_slot;
  logic            start_mb;
  logic            stream_active;
  logic      [4:0] stream_idx;
  logic            stream_wr;
  logic      [4:0] stream_wr_blk;
  logic      [4:0] stream_rd_blk;
  blk_t            rx_rd_data;

  assign info.ready  = !rx_info_valid;
  assign recon.ready = !slot_full[wr_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_info_valid <= 1'b0;
      slot_full     <= '0;
      wr_slot       <= 1'b0;
      rd_slot       <= 1'b0;
    end else begin
      if (info.valid && info.ready) rx_info_valid <= 1'b1;
      else if (start_mb) rx_info_valid <= 1'b0;

      if (recon.valid && recon.ready && recon.blk == BLK_W'(NUM_BLKS - 1)) begin
        slot_full[wr_slot] <= 1'b1;
        wr_slot            <= !wr_slot;
      end
      if (stream_active && stream_idx == 5'(NUM_BLKS - 1)) begin
        slot_full[rd_slot] <= 1'b0;
        rd_slot            <= !rd_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (info.valid && info.ready) rx_info <= info.info;
  end

  ids_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(64)
  ) u_rx (
      .clk    (clk),
      .wr_en  (recon.valid && recon.ready),
      .wr_addr({wr_slot, recon.blk}),
      .wr_data(recon.pix),
      .rd_en  (stream_active),
      .rd_addr({rd_slot, stream_rd_blk}),
      .rd_data(rx_rd_data)
  );

  // Stream order follows the vertical edge order: luma by columns, then
  // chroma column 0 of Cb and Cr, then column 1.
  always_comb begin
    if (!stream_idx[4]) begin
      stream_rd_blk = luma_blk(stream_idx[3:2], stream_idx[1:0]);
    end else begin
      stream_rd_blk = {2'b10, stream_idx[1], stream_idx[0], stream_idx[2]};
    end
  end

  // ==========================================================================
  // Macroblock sequence
  // ==========================================================================
  // Addresses and the bottom flag of the record are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  dbf_info_t              cur;
  /* verilator lint_on UNUSEDSIGNAL */
  edge_par_t              left_par;
  edge_par_t              top_par;
  edge_par_t              lt_bottom;
  logic                   first_mb;
  logic                   lt_valid;
  logic      [MB_X_W-1:0] lt_mb_x;
  logic      [MB_Y_W-1:0] lt_mb_y;
  logic                   lt_last_row;
  logic                   run_first;
  logic                   ops_issued;
  logic                   luma_v0_done;
  logic                   chroma_v0_done;
  logic                   luma_final;
  logic                   chroma_final;
  logic                   ls_written;
  logic                   t_done;
  logic                   ops_done;
  logic                   mb_done;
  logic                   flush_done;
  emit_e                  emit;
  logic      [       4:0] emit_row;
  logic                   emit_push;
  logic                   emit_ready;
  logic                   ls_wr_en;
  logic                   ls_rd_en;
  logic      [  MB_X_W:0] ls_rd_addr;
  logic      [  MB_X_W:0] ls_wr_addr;
  logic      [MB_Y_W-1:0] ls_rd_row;
  logic                   ls_rd_ready;
  logic                   ls_wr_ready;
  logic      [  LS_W-1:0] ls_wr_data;
  logic      [  LS_W-1:0] ls_rd_data;
  logic                   top_load;
  logic                   bypass;
  logic      [  LS_W-1:0] bypass_data;
  logic      [       8:0] last_row_y;

  assign last_row_y = pic.params.height_mbs - 9'd1;
  assign start_mb = (state == S_IDLE) && rx_info_valid && slot_full[rd_slot] && ls_rd_ready;
  assign mb_done = (state == S_RUN) && ops_done && (emit == EM_DONE) && (ls_written || !lt_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      first_mb      <= 1'b1;
      lt_valid      <= 1'b0;
      run_first     <= 1'b0;
      stream_active <= 1'b0;
      stream_idx    <= '0;
    end else begin
      run_first <= start_mb;
      case (state)
        S_IDLE: begin
          if (start_mb) begin
            state         <= S_RUN;
            lt_valid      <= !first_mb;
            first_mb      <= 1'b0;
            stream_active <= 1'b1;
            stream_idx    <= '0;
          end
        end
        S_RUN: begin
          if (mb_done) state <= cur.last ? S_FLUSH : S_IDLE;
        end
        S_FLUSH: begin
          if (flush_done) begin
            state    <= S_IDLE;
            first_mb <= 1'b1;
          end
        end
        default: state <= S_IDLE;
      endcase

      if (stream_active) begin
        stream_idx <= stream_idx + 5'd1;
        if (stream_idx == 5'(NUM_BLKS - 1)) stream_active <= 1'b0;
      end
    end
  end

  // Macroblock records
  always_ff @(posedge clk) begin
    if (start_mb) begin
      cur <= rx_info;
      left_par <= edge_of(
          cur.intra,
          cur.qp_y,
          cur.slice_num,
          cur.nonzero,
          cur.transform_8x8,
          cur.ref_id,
          cur.mv,
          1'b0
      );
      lt_bottom <= edge_of(
          cur.intra,
          cur.qp_y,
          cur.slice_num,
          cur.nonzero,
          cur.transform_8x8,
          cur.ref_id,
          cur.mv,
          1'b1
      );
      lt_mb_x <= cur.mb_x;
      lt_mb_y <= cur.mb_y;
    end
    if (mb_done && cur.last) begin
      lt_mb_x <= cur.mb_x;
      lt_mb_y <= cur.mb_y;
    end
  end

  assign lt_last_row = ({1'b0, lt_mb_y} == last_row_y);

  always_ff @(posedge clk) begin
    stream_wr     <= stream_active;
    stream_wr_blk <= stream_rd_blk;
  end

  // ==========================================================================
  // Block buffers
  // ==========================================================================
  blk_t [NUM_BLKS-1:0] cur_blk;
  blk_t [NUM_BLKS-1:0] left_blk;
  blk_t [TOP_BLKS-1:0] top_blk;
  logic                wb_valid;
  src_e                wb_p_src;
  logic [         4:0] wb_p_idx;
  logic [         4:0] wb_q_idx;
  blk_t                wb_p_data;
  blk_t                wb_q_data;
  logic [        15:0] wb_p_mask;
  logic [        15:0] wb_q_mask;

  function automatic blk_t merge(input blk_t old, input blk_t upd, input logic [15:0] mask);
    blk_t v;
    for (int k = 0; k < 16; k++) v[k] = mask[k] ? upd[k] : old[k];
    return v;
  endfunction

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BLKS; b++) begin
      if (stream_wr && stream_wr_blk == 5'(b)) begin
        cur_blk[b] <= rx_rd_data;
      end else if (wb_valid && wb_q_idx == 5'(b)) begin
        cur_blk[b] <= merge(cur_blk[b], wb_q_data, wb_q_mask);
      end else if (wb_valid && wb_p_src == SRC_CUR && wb_p_idx == 5'(b)) begin
        cur_blk[b] <= merge(cur_blk[b], wb_p_data, wb_p_mask);
      end
    end

    for (int b = 0; b < NUM_BLKS; b++) begin
      if (start_mb || (mb_done && cur.last)) begin
        left_blk[b] <= cur_blk[b];
      end else if (wb_valid && wb_p_src == SRC_LEFT && wb_p_idx == 5'(b)) begin
        left_blk[b] <= merge(left_blk[b], wb_p_data, wb_p_mask);
      end
    end

    for (int b = 0; b < TOP_BLKS; b++) begin
      if (top_load) begin
        if (b < 4) top_blk[b] <= bypass ? bypass_data[128*b+:128] : ls_rd_data[128*b+:128];
        else
          top_blk[b] <= {
            bypass ? bypass_data[512+64*(b-4)+:64] : ls_rd_data[512+64*(b-4)+:64], 64'd0
          };
      end else if (wb_valid && wb_p_src == SRC_TOP && wb_p_idx == 5'(b)) begin
        top_blk[b] <= merge(top_blk[b], wb_p_data, wb_p_mask);
      end
    end

    if (top_load)
      top_par <= bypass ? edge_par_t'(bypass_data[LS_W-1-:PAR_W]) :
        edge_par_t'(ls_rd_data[LS_W-1-:PAR_W]);
  end

  // ==========================================================================
  // Line store of pending rows
  // ==========================================================================
  // One word per MB column: luma rows 12 to 15, chroma rows 6 and 7 of Cb and
  // Cr, and the parameters of the bottom blocks. A left macroblock is written
  // once the current one has filtered its left edge. When the left one ends a
  // row it is written in the cycle of the top read, which takes the written
  // word instead when both address the same column (one-column pictures).
  always_comb begin
    ls_wr_data = '0;
    for (int s = 0; s < 4; s++) begin
      ls_wr_data[128*s+:128] = left_blk[luma_blk(2'(s), 2'd3)];
    end
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < 2; s++) begin
        ls_wr_data[512+128*c+64*s+:64] = left_blk[16+4*c+2+s][15:8];
      end
    end
    ls_wr_data[LS_W-1-:PAR_W] = lt_bottom;
  end

  // The top word is ready before start_mb and stays so until it is read in
  // the next cycle.
  assign ls_rd_en = run_first;
  assign ls_rd_addr = run_first ? (MB_X_W + 1)'(cur.mb_x) : (MB_X_W + 1)'(rx_info.mb_x);
  assign ls_rd_row = run_first ? cur.mb_y : rx_info.mb_y;
  assign ls_wr_addr = (MB_X_W + 1)'(lt_mb_x);
  assign ls_wr_en = (state == S_RUN) && lt_valid && !ls_written && chroma_final && ls_wr_ready;

  // The left macroblock is final at once when the current one starts a row,
  // otherwise after the current one filtered its left edges.
  assign luma_final = (cur.mb_x == '0) || luma_v0_done;
  assign chroma_final = (cur.mb_x == '0) || chroma_v0_done;

  always_ff @(posedge clk) begin
    if (!rst_n || start_mb) ls_written <= 1'b0;
    else if (ls_wr_en) ls_written <= 1'b1;
  end

  always_ff @(posedge clk) begin
    top_load    <= ls_rd_en;
    bypass      <= ls_rd_en && ls_wr_en && (ls_wr_addr == ls_rd_addr);
    bypass_data <= ls_wr_data;
  end

  ids_line_store #(
      .WIDTH(LS_W),
      .SMALL(SMALL)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .pic_start(pic.start),
      .width    (pic.params.width_mbs),
      .wr_en    (ls_wr_en),
      .wr_col   (ls_wr_addr),
      .wr_data  (ls_wr_data),
      .wr_ready (ls_wr_ready),
      .rd_en    (ls_rd_en),
      .rd_row   (ls_rd_row),
      .rd_col   (ls_rd_addr),
      .rd_data  (ls_rd_data),
      .rd_ready (ls_rd_ready),
      .spill    (spill)
  );


  // ==========================================================================
  // Edge segment sequence
  // ==========================================================================
  // Ops 0..15 luma vertical, 16..23 chroma vertical, 24..39 luma horizontal,
  // 40..47 chroma horizontal. Each op covers one 4-line segment in GROUPS
  // steps of LINES lines.
  logic [   OP_W-1:0] op_n;
  logic [GROUP_W-1:0] op_g;
  logic               issue;
  logic               op_vertical;
  logic               op_chroma;
  logic               op_comp;
  logic [        1:0] op_edge;
  logic [        1:0] op_seg;
  src_e               op_p_src;
  logic [        4:0] op_p_idx;
  logic [        4:0] op_q_idx;

  // The first op decodes two cycles after the stream starts, so each block is
  // loaded by the time its first op reads it.
  assign issue = (state == S_RUN) && !ops_issued && !run_first;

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
        op_n <= op_n + 1'b1;
        if (op_n == OP_LAST) ops_issued <= 1'b1;
      end
    end
  end

  // Decode
  always_comb begin
    logic [3:0] m;
    op_vertical = (op_n < OP_W'(24));
    op_chroma   = (op_n >= OP_W'(16) && op_n < OP_W'(24)) || (op_n >= OP_W'(40));
    if (op_n < OP_W'(16)) m = 4'(op_n);
    else if (op_n < OP_W'(24)) m = 4'(op_n - OP_W'(16));
    else if (op_n < OP_W'(40)) m = 4'(op_n - OP_W'(24));
    else m = 4'(op_n - OP_W'(40));

    if (!op_chroma) begin
      op_comp  = 1'b0;
      op_edge  = m[3:2];
      op_seg   = m[1:0];
      op_q_idx = op_vertical ? luma_blk(op_edge, op_seg) : luma_blk(op_seg, op_edge);
      if (op_edge == 2'd0) begin
        op_p_src = op_vertical ? SRC_LEFT : SRC_TOP;
        op_p_idx = op_vertical ? luma_blk(2'd3, op_seg) : {3'd0, op_seg};
      end else begin
        op_p_src = SRC_CUR;
        op_p_idx = op_vertical ? luma_blk(op_edge - 2'd1, op_seg) :
            luma_blk(op_seg, op_edge - 2'd1);
      end
    end else begin
      op_comp = m[1];
      op_edge = {1'b0, m[2]};
      op_seg = {1'b0, m[0]};
      op_q_idx = op_vertical ? {2'b10, op_comp, op_seg[0], op_edge[0]} :
          {2'b10, op_comp, op_edge[0], op_seg[0]};
      if (op_edge == 2'd0) begin
        op_p_src = op_vertical ? SRC_LEFT : SRC_TOP;
        op_p_idx = op_vertical ? {2'b10, op_comp, op_seg[0], 1'b1} : {3'd1, op_comp, op_seg[0]};
      end else begin
        op_p_src = SRC_CUR;
        op_p_idx = op_vertical ? {2'b10, op_comp, op_seg[0], 1'b0} : {2'b10, op_comp, 1'b0, op_seg[0]};
      end
    end
  end

  // ==========================================================================
  // Boundary strength and thresholds
  // ==========================================================================
  logic                                    left_en;
  logic                                    top_en;
  logic                                    inner_en;
  logic                                    edge_en;
  logic                                    p_intra;
  logic                                    p_coded;
  ref_id_t [      1:0]                     p_ref;
  logic    [      1:0][1:0][MV_W-1:0]      p_mv;
  ref_id_t [      1:0]                     q_ref;
  logic    [      1:0][1:0][MV_W-1:0]      q_mv;
  logic    [      2:0]                     bs_calc;
  logic    [      2:0]                     bs_luma;
  logic    [      1:0][1:0][     3:0][2:0] bs_tab;  // [horizontal][edge 0 or 2][segment]
  logic    [LINES-1:0][2:0]                line_bs;
  logic    [      5:0]                     qp_p;
  logic    [      7:0]                     th_alpha;
  logic    [      4:0]                     th_beta;
  logic    [      2:0][4:0]                th_tc0;

  assign inner_en = (cur.disable_deblocking_idc != 2'd1);
  assign left_en  = inner_en && (cur.mb_x != '0) &&
      !(cur.disable_deblocking_idc == 2'd2 && left_par.slice_num != cur.slice_num);
  assign top_en   = inner_en && (cur.mb_y != '0) &&
      !(cur.disable_deblocking_idc == 2'd2 && top_par.slice_num != cur.slice_num);

  always_comb begin
    edge_en = (op_edge == 2'd0) ? (op_vertical ? left_en : top_en) :
        (inner_en && (!cur.transform_8x8 || !op_edge[0]));
    for (int l = 0; l < 2; l++) begin
      q_ref[l] = cur.ref_id[l][op_q_idx[3:2]];
      q_mv[l]  = cur.mv[l][op_q_idx[3:0]];
    end
    if (op_edge == 2'd0) begin
      p_intra = op_vertical ? left_par.intra : top_par.intra;
      p_coded = op_vertical ? left_par.coded[op_seg] : top_par.coded[op_seg];
      qp_p    = op_vertical ? left_par.qp_y : top_par.qp_y;
      for (int l = 0; l < 2; l++) begin
        p_ref[l] = op_vertical ? left_par.ref_id[l][op_seg[1]] : top_par.ref_id[l][op_seg[1]];
        p_mv[l]  = op_vertical ? left_par.mv[l][op_seg] : top_par.mv[l][op_seg];
      end
    end else begin
      p_intra = cur.intra;
      p_coded = blk_coded(cur.nonzero, cur.transform_8x8, op_p_idx[3:0]);
      qp_p    = cur.qp_y;
      for (int l = 0; l < 2; l++) begin
        p_ref[l] = cur.ref_id[l][op_p_idx[3:2]];
        p_mv[l]  = cur.mv[l][op_p_idx[3:0]];
      end
    end
  end

  ids_dbf_bs u_bs (
      .mb_edge(op_edge == 2'd0),
      .field  (cur.field),
      .p_intra(p_intra),
      .p_coded(p_coded),
      .p_ref  (p_ref),
      .p_mv   (p_mv),
      .q_intra(cur.intra),
      .q_coded(blk_coded(cur.nonzero, cur.transform_8x8, op_q_idx[3:0])),
      .q_ref  (q_ref),
      .q_mv   (q_mv),
      .bs     (bs_calc)
  );

  assign bs_luma = edge_en ? bs_calc : 3'd0;

  // Chroma lines 2k and 2k + 1 take the strength of luma lines 4k to 4k + 3
  always_comb begin
    logic line_half;
    for (int k = 0; k < LINES; k++) begin
      line_half = 1'((int'(op_g) * LINES + k) >> 1);
      if (op_chroma) line_bs[k] = bs_tab[!op_vertical][op_edge[0]][{op_seg[0], line_half}];
      else line_bs[k] = bs_luma;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && !op_chroma && !op_edge[0]) bs_tab[!op_vertical][op_edge[1]][op_seg] <= bs_luma;
  end

  ids_dbf_thresh u_thresh (
      .qp_p(qp_p),
      .qp_q(cur.qp_y),
      .chroma(op_chroma),
      .chroma_offset(op_comp ? pic.params.second_chroma_qp_index_offset :
                               pic.params.chroma_qp_index_offset),
      .offset_a(cur.filter_offset_a),
      .offset_b(cur.filter_offset_b),
      .alpha(th_alpha),
      .beta(th_beta),
      .tc0(th_tc0)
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
  src_e                    ds_p_src;
  logic [        4:0]      ds_p_idx;
  logic [        4:0]      ds_q_idx;
  logic [  LINES-1:0][2:0] ds_bs;
  logic [        7:0]      ds_alpha;
  logic [        4:0]      ds_beta;
  logic [        2:0][4:0] ds_tc0;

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
      ds_p_idx    <= op_p_idx;
      ds_q_idx    <= op_q_idx;
      ds_bs       <= line_bs;
      ds_alpha    <= th_alpha;
      ds_beta     <= th_beta;
      ds_tc0      <= th_tc0;
    end
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================
  logic                    rs_valid;
  logic [   OP_W-1:0]      rs_n;
  logic [GROUP_W-1:0]      rs_g;
  logic                    rs_vertical;
  logic                    rs_chroma;
  src_e                    rs_p_src;
  logic [        4:0]      rs_p_idx;
  logic [        4:0]      rs_q_idx;
  blk_t                    rs_p;
  blk_t                    rs_q;
  logic [  LINES-1:0][2:0] rs_bs;
  logic [        7:0]      rs_alpha;
  logic [        4:0]      rs_beta;
  logic [        2:0][4:0] rs_tc0;
  blk_t                    p_read;

  always_comb begin
    case (ds_p_src)
      SRC_LEFT: p_read = left_blk[ds_p_idx];
      SRC_TOP:  p_read = top_blk[ds_p_idx[2:0]];
      default:  p_read = cur_blk[ds_p_idx];
    endcase
  end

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
      rs_p_idx    <= ds_p_idx;
      rs_q_idx    <= ds_q_idx;
      rs_p        <= p_read;
      rs_q        <= cur_blk[ds_q_idx];
      rs_bs       <= ds_bs;
      rs_alpha    <= ds_alpha;
      rs_beta     <= ds_beta;
      rs_tc0      <= ds_tc0;
    end
  end

  // ==========================================================================
  // Filter stages
  // ==========================================================================
  // Line k of a step is line rs_g * LINES + k of the segment: a row of both
  // blocks for vertical edges, a column for horizontal edges.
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

  logic               f1_valid;
  logic [   OP_W-1:0] f1_n;
  logic [GROUP_W-1:0] f1_g;
  logic               f1_vertical;
  src_e               f1_p_src;
  logic [        4:0] f1_p_idx;
  logic [        4:0] f1_q_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) f1_valid <= 1'b0;
    else f1_valid <= rs_valid;
  end

  always_ff @(posedge clk) begin
    if (rs_valid) begin
      f1_n        <= rs_n;
      f1_g        <= rs_g;
      f1_vertical <= rs_vertical;
      f1_p_src    <= rs_p_src;
      f1_p_idx    <= rs_p_idx;
      f1_q_idx    <= rs_q_idx;
    end
  end

  // Write-back of the changed samples
  always_comb begin
    logic [1:0] line;
    wb_valid  = f1_valid;
    wb_p_src  = f1_p_src;
    wb_p_idx  = f1_p_idx;
    wb_q_idx  = f1_q_idx;
    wb_p_data = '0;
    wb_q_data = '0;
    wb_p_mask = '0;
    wb_q_mask = '0;
    for (int k = 0; k < LINES; k++) begin
      line = 2'(int'(f1_g) * LINES + k);
      for (int d = 0; d < 3; d++) begin
        wb_p_data[pos(f1_vertical, 1'b1, line, 2'(d))] = out_p[k][d];
        wb_q_data[pos(f1_vertical, 1'b0, line, 2'(d))] = out_q[k][d];
        wb_p_mask[pos(f1_vertical, 1'b1, line, 2'(d))] = out_filtered[k];
        wb_q_mask[pos(f1_vertical, 1'b0, line, 2'(d))] = out_filtered[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start_mb) begin
      luma_v0_done   <= 1'b0;
      chroma_v0_done <= 1'b0;
      t_done         <= 1'b0;
      ops_done       <= 1'b0;
    end else if (f1_valid && f1_g == GROUP_W'(GROUPS - 1)) begin
      if (f1_n == OP_LUMA_V0) luma_v0_done <= 1'b1;
      if (f1_n == OP_CHROMA_V0) chroma_v0_done <= 1'b1;
      if (f1_n == OP_LAST_T) t_done <= 1'b1;
      if (f1_n == OP_LAST) ops_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Row segments
  // ==========================================================================
  logic [       4:0] emit_rows;
  logic [       4:0] luma_rows;
  logic              emit_last_row;
  logic              seg_plane;
  logic [      11:0] seg_y;
  logic [MB_X_W-1:0] seg_mb_x;
  blk_t              seg_data;
  logic              seg_last;

  assign luma_rows = lt_last_row ? 5'd16 : 5'd13;
  assign emit_rows = (emit == EM_TOP) ? 5'd4 : (lt_last_row ? 5'd24 : 5'd20);
  assign emit_last_row = (emit_row == emit_rows - 5'd1);
  assign emit_push     = emit_ready && ((emit == EM_TOP) || ((emit == EM_LEFT) &&
      ((state == S_FLUSH) || (emit_row < luma_rows) || chroma_final)));
  assign flush_done = (state == S_FLUSH) && emit_push && emit_last_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit     <= EM_DONE;
      emit_row <= '0;
    end else if (start_mb) begin
      emit     <= EM_WAIT;
      emit_row <= '0;
    end else if (mb_done && cur.last) begin
      emit     <= EM_LEFT;
      emit_row <= '0;
    end else begin
      case (emit)
        EM_WAIT: begin
          if (state == S_RUN && !lt_valid) emit <= EM_TOP_WAIT;
          else if (state == S_RUN && luma_final) emit <= EM_LEFT;
        end
        EM_LEFT: begin
          if (emit_push) begin
            emit_row <= emit_last_row ? '0 : emit_row + 5'd1;
            if (emit_last_row) emit <= (state == S_FLUSH) ? EM_DONE : EM_TOP_WAIT;
          end
        end
        // The rows above are final once the last top edge op is written
        EM_TOP_WAIT: begin
          if (t_done) emit <= (cur.mb_y != '0) ? EM_TOP : EM_DONE;
        end
        EM_TOP: begin
          if (emit_push) begin
            emit_row <= emit_last_row ? '0 : emit_row + 5'd1;
            if (emit_last_row) emit <= EM_DONE;
          end
        end
        default: emit <= emit;
      endcase
    end
  end

  // Segment contents, NV12 chroma with Cb first
  always_comb begin
    logic [4:0] row;
    row      = '0;
    seg_data = '0;
    seg_last = (state == S_FLUSH) && emit_last_row;
    if (emit == EM_TOP) begin
      seg_mb_x = cur.mb_x;
      if (emit_row < 5'd3) begin
        seg_plane = PLANE_LUMA;
        seg_y     = 12'({cur.mb_y - 1'b1, 4'd13}) + 12'(emit_row);
        for (int k = 0; k < 16; k++) seg_data[k] = top_blk[k/4][4*(1+int'(emit_row))+k%4];
      end else begin
        seg_plane = PLANE_CHROMA;
        seg_y     = 12'({cur.mb_y - 1'b1, 3'd7});
        for (int k = 0; k < 8; k++) begin
          seg_data[2*k]   = top_blk[4+k/4][12+k%4];
          seg_data[2*k+1] = top_blk[6+k/4][12+k%4];
        end
      end
    end else begin
      seg_mb_x = lt_mb_x;
      if (emit_row < luma_rows) begin
        row       = emit_row;
        seg_plane = PLANE_LUMA;
        seg_y     = 12'({lt_mb_y, 4'd0}) + 12'(row);
        for (int k = 0; k < 16; k++) begin
          seg_data[k] = left_blk[luma_blk(2'(k/4), row[3:2])][{row[1:0], 2'(k%4)}];
        end
      end else begin
        row       = emit_row - luma_rows;
        seg_plane = PLANE_CHROMA;
        seg_y     = 12'({lt_mb_y, 3'd0}) + 12'(row);
        for (int k = 0; k < 8; k++) begin
          seg_data[2*k]   = left_blk[16+2*row[2]+k/4][{row[1:0], 2'(k%4)}];
          seg_data[2*k+1] = left_blk[20+2*row[2]+k/4][{row[1:0], 2'(k%4)}];
        end
      end
    end
  end

  logic [SEG_W-1:0] pix_data;
  logic             pix_plane;

  // The push waits for room, so the fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      1:0] pix_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ids_fifo #(
      .WIDTH(SEG_W),
      .DEPTH(2)
  ) u_pix_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_push),
      .in_ready (emit_ready),
      .in_data  ({seg_plane, seg_mb_x, seg_y, seg_data, seg_last}),
      .out_valid(pix.valid),
      .out_ready(pix.ready),
      .out_data (pix_data),
      .count    (pix_count)
  );

  assign {pix_plane, pix.mb_x, pix.y, pix.data, pix.last} = pix_data;
  assign pix.plane = plane_e'(pix_plane);

endmodule
