// ============================================================================
// ids_dbf.sv : deblocking filter with adjacent memory and write-back rows
// ============================================================================

// A macroblock is filtered in its own block buffer, with the left macroblock
// (in MBAFF the left pair) in the left buffers and the rows above in the top
// store. In MBAFF the top macroblock of the pair waits in the pair buffer
// while the bottom one is filtered. Blocks hold a macroblock's own rows, so a
// field macroblock keeps its field lines together.
module ids_dbf
  import ids_pkg::*;
  import ids_dbf_pkg::*;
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

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_FLUSH
  } state_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Blocks 5, 7, 13, 15 (right column) or 10, 11, 14, 15 (bottom row). The
  // record's address and position fields are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic edge_par_t edge_of(input dbf_info_t mb, input logic mbaff, input logic bottom);
    edge_par_t       e;
    logic      [3:0] blk;
    int              quadrant;
    e.field     = mbaff && mb.field;
    e.intra     = mb.intra;
    e.qp_y      = mb.qp_y;
    e.slice_num = mb.slice_num;
    for (int s = 0; s < 4; s++) begin
      blk        = 4'(bottom ? luma_blk(2'(s), 2'd3) : luma_blk(2'd3, 2'(s)));
      e.coded[s] = blk_coded(mb.nonzero, mb.transform_8x8, blk);
      for (int l = 0; l < 2; l++) e.mv[l][s] = mb.mv[l][blk];
    end
    for (int h = 0; h < 2; h++) begin
      quadrant = bottom ? 2 + h : 1 + 2 * h;
      for (int l = 0; l < 2; l++) e.ref_id[l][h] = mb.ref_id[l][quadrant];
    end
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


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
  logic            mbaff;

  assign info.ready  = !rx_info_valid;
  assign recon.ready = !slot_full[wr_slot];

  // Stable for the whole picture
  always_ff @(posedge clk) mbaff <= pic.params.mbaff;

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

  // Stream order follows the op order: luma column 0, chroma column 0 of Cb
  // and Cr, luma columns 1 to 3, chroma column 1.
  always_comb begin
    if (stream_idx < 5'd4) begin
      stream_rd_blk = luma_blk(2'd0, stream_idx[1:0]);
    end else if (stream_idx < 5'd8) begin
      stream_rd_blk = {2'b10, stream_idx[1], stream_idx[0], 1'b0};
    end else if (stream_idx < 5'd20) begin
      stream_rd_blk = luma_blk(2'(5'(stream_idx - 5'd4) >> 2), stream_idx[1:0]);
    end else begin
      stream_rd_blk = {2'b10, stream_idx[1], stream_idx[0], 1'b1};
    end
  end

  // ==========================================================================
  // Macroblock sequence
  // ==========================================================================
  // The address field of the record is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  dbf_info_t                    cur;
  /* verilator lint_on UNUSEDSIGNAL */
  edge_par_t [             1:0] left_par;
  edge_par_t [             1:0] top_par;
  edge_par_t [             1:0] lt_bottom;
  edge_par_t                    pair_right;
  edge_par_t                    pair_bottom;
  logic                         left_field;
  logic                         above_field;
  logic                         cur_field;
  logic                         cur_bottom;
  logic                         rx_bottom;
  logic                         first_mb;
  logic                         lt_valid;
  logic      [      MB_X_W-1:0] lt_mb_x;
  logic      [      MB_Y_W-1:0] lt_mb_y;
  logic                         lt_last_row;
  logic                         run_first;
  logic                         run_second;
  logic                         left_done;
  logic                         left_here;
  logic                         ls_here;
  logic      [             1:0] left_half;
  logic                         left_final;
  logic                         top_here;
  logic                         has_top;
  logic      [      MB_Y_W-1:0] pair_row;
  logic                         ls_written;
  logic                         top_done;
  logic                         ops_done;
  logic                         mb_done;
  logic                         flush_done;
  logic                         emit_done;
  logic                         new_pair;
  logic                         pair_end;
  logic                         ls_wr_en;
  logic                         ls_rd_en;
  logic      [        MB_X_W:0] ls_rd_addr;
  logic      [        MB_X_W:0] ls_wr_addr;
  logic      [      MB_Y_W-1:0] ls_rd_row;
  logic                         ls_rd_ready;
  logic                         ls_wr_ready;
  logic                         top_load;
  logic      [128*TOP_BLKS-1:0] top_data;
  edge_par_t [             1:0] top_bottom;
  logic      [             8:0] last_row_y;
  logic      [            11:0] lt_y0;
  logic      [            11:0] cur_y0;

  assign cur_field = mbaff && cur.field;
  assign cur_bottom = mbaff && cur.bottom;
  assign rx_bottom = mbaff && rx_info.bottom;
  assign pair_row = mbaff ? (cur.mb_y >> 1) : cur.mb_y;
  assign left_field = left_par[0].field;
  assign above_field = mbaff && (pair_row != '0) && top_par[0].field;
  assign last_row_y = pic.params.height_mbs - 9'd1;
  assign start_mb = (state == S_IDLE) && rx_info_valid && slot_full[rd_slot] && ls_rd_ready;
  assign new_pair = start_mb && !rx_bottom;
  assign pair_end = mb_done && cur.last;
  assign mb_done = (state == S_RUN) && ops_done && emit_done && (ls_written || !ls_here);
  assign lt_last_row = ({1'b0, lt_mb_y} == last_row_y);
  assign lt_y0 = mbaff ? 12'({lt_mb_y >> 1, 5'd0}) : 12'({lt_mb_y, 4'd0});
  assign cur_y0 = mbaff ? 12'({cur.mb_y >> 1, 5'd0}) : 12'({cur.mb_y, 4'd0});

  // The left pair is stored by the bottom macroblock, or by the top one when
  // the pair starts a row and the left pair ended the row above. Beside a
  // frame pair each macroblock sends the half of the left pair it filtered.
  assign ls_here = lt_valid && (!mbaff || ((cur.mb_x == '0) ? !cur.bottom : cur.bottom));
  assign left_here = ls_here || (lt_valid && mbaff && cur.mb_x != '0 && !cur.field);
  assign left_half = (!mbaff || state == S_FLUSH || cur.mb_x == '0 || cur.field) ? 2'd0 :
      (cur.bottom ? 2'd2 : 2'd1);
  assign left_final = (cur.mb_x == '0) || left_done;
  assign top_here = mbaff ? (cur.bottom && pair_row != '0) : (cur.mb_y != '0);
  assign has_top = cur_field ? (pair_row != '0) : (cur_bottom || pair_row != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      first_mb      <= 1'b1;
      lt_valid      <= 1'b0;
      run_first     <= 1'b0;
      run_second    <= 1'b0;
      stream_active <= 1'b0;
      stream_idx    <= '0;
    end else begin
      run_first  <= start_mb;
      run_second <= run_first;
      case (state)
        S_IDLE: begin
          if (start_mb) state <= S_RUN;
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

      if (start_mb) begin
        first_mb      <= 1'b0;
        stream_active <= 1'b1;
        stream_idx    <= '0;
        if (!rx_bottom) lt_valid <= !first_mb;
      end else if (stream_active) begin
        stream_idx <= stream_idx + 5'd1;
        if (stream_idx == 5'(NUM_BLKS - 1)) stream_active <= 1'b0;
      end
    end
  end

  // Macroblock records. A new pair, or the end of the picture, moves the
  // finished pair into the left buffers.
  always_ff @(posedge clk) begin
    if (start_mb) cur <= rx_info;
    if (new_pair || pair_end) begin
      if (mbaff) begin
        left_par[0]  <= pair_right;
        left_par[1]  <= edge_of(cur, 1'b1, 1'b0);
        lt_bottom[0] <= pair_bottom;
      end else begin
        left_par[0]  <= edge_of(cur, 1'b0, 1'b0);
        left_par[1]  <= edge_of(cur, 1'b0, 1'b0);
        lt_bottom[0] <= edge_of(cur, 1'b0, 1'b1);
      end
      lt_bottom[1] <= edge_of(cur, mbaff, 1'b1);
      lt_mb_x      <= cur.mb_x;
      lt_mb_y      <= cur.mb_y;
    end
    if (start_mb && rx_bottom) begin
      pair_right  <= edge_of(cur, 1'b1, 1'b0);
      pair_bottom <= edge_of(cur, 1'b1, 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    stream_wr     <= stream_active;
    stream_wr_blk <= stream_rd_blk;
  end

  // ==========================================================================
  // Block buffers
  // ==========================================================================
  blk_t   [         1:0][NUM_BLKS-1:0] left_blk;
  blk_t   [TOP_BLKS-1:0]               top_blk;
  logic                                wb_valid;
  logic   [         1:0]               wb_p_src;
  logic                                wb_p_mb;
  logic   [         3:0][         6:0] wb_p_ptr;
  logic   [         3:0][         6:0] wb_q_ptr;
  slice_t [         3:0]               wb_p_data;
  slice_t [         3:0]               wb_q_data;
  logic   [         3:0][         3:0] wb_p_mask;
  logic   [         3:0][         3:0] wb_q_mask;
  blk_t                                p_read;
  blk_t                                q_read;
  logic   [         1:0]               rd_p_src;
  logic                                rd_p_mb;
  logic   [         3:0][         6:0] rd_p_ptr;
  logic   [         3:0][         6:0] rd_q_ptr;

  ids_dbf_buf u_buf (
      .clk        (clk),
      .mbaff      (mbaff),
      .stream_wr  (stream_wr),
      .stream_blk (stream_wr_blk),
      .stream_data(rx_rd_data),
      .pair_load  (start_mb && rx_bottom),
      .left_load  (new_pair || pair_end),
      .top_load   (top_load),
      .top_data   (top_data),
      .wb_valid   (wb_valid),
      .wb_p_src   (wb_p_src),
      .wb_p_mb    (wb_p_mb),
      .wb_p_ptr   (wb_p_ptr),
      .wb_q_ptr   (wb_q_ptr),
      .wb_p_data  (wb_p_data),
      .wb_q_data  (wb_q_data),
      .wb_p_mask  (wb_p_mask),
      .wb_q_mask  (wb_q_mask),
      .rd_p_src   (rd_p_src),
      .rd_p_mb    (rd_p_mb),
      .rd_p_ptr   (rd_p_ptr),
      .rd_q_ptr   (rd_q_ptr),
      .p_read     (p_read),
      .q_read     (q_read),
      .left_blk   (left_blk),
      .top_blk    (top_blk)
  );

  always_ff @(posedge clk) begin
    if (top_load) top_par <= top_bottom;
  end

  // ==========================================================================
  // Line store of pending rows
  // ==========================================================================
  // A left pair is written once the current one has filtered its left edges.
  // When the left pair ends a row it is written in the cycle of the top read.
  // The top word is ready before start_mb and stays so until it is read in
  // the next cycle.
  assign ls_rd_en   = run_first && !cur_bottom;
  assign ls_rd_addr = run_first ? (MB_X_W + 1)'(cur.mb_x) : (MB_X_W + 1)'(rx_info.mb_x);
  assign ls_rd_row  = run_first ? pair_row : (mbaff ? (rx_info.mb_y >> 1) : rx_info.mb_y);
  assign ls_wr_addr = (MB_X_W + 1)'(lt_mb_x);
  assign ls_wr_en   = (state == S_RUN) && ls_here && !ls_written && left_final && ls_wr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start_mb) ls_written <= 1'b0;
    else if (ls_wr_en) ls_written <= 1'b1;
  end

  ids_dbf_store #(
      .SMALL(SMALL)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .pic_start  (pic.start),
      .width      (pic.params.width_mbs),
      .mbaff      (mbaff),
      .left_field (left_field),
      .left_blk   (left_blk),
      .left_bottom(lt_bottom),
      .wr_en      (ls_wr_en),
      .wr_addr    (ls_wr_addr),
      .wr_ready   (ls_wr_ready),
      .rd_en      (ls_rd_en),
      .rd_row     (ls_rd_row),
      .rd_addr    (ls_rd_addr),
      .rd_ready   (ls_rd_ready),
      .top_load   (top_load),
      .top_data   (top_data),
      .top_bottom (top_bottom),
      .spill      (spill)
  );

  // ==========================================================================
  // Edge ops
  // ==========================================================================
  // The first op decodes three cycles after the stream starts, so op n reads
  // blocks up to stream position n + 1, which a parity-grouped left-edge op
  // of a frame macroblock beside a field pair needs.
  ids_dbf_edge #(
      .LINES(LINES)
  ) u_edge (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_mb   (start_mb),
      .run        ((state == S_RUN) && !run_first && !run_second),
      .mbaff      (mbaff),
      .cur        (cur),
      .cur_field  (cur_field),
      .cur_bottom (cur_bottom),
      .left_field (left_field),
      .above_field(above_field),
      .has_top    (has_top),
      .left_par   (left_par),
      .top_par    (top_par),
      .pair_bottom(pair_bottom),
      .cb_offset  (pic.params.chroma_qp_index_offset),
      .cr_offset  (pic.params.second_chroma_qp_index_offset),
      .rd_p_src   (rd_p_src),
      .rd_p_mb    (rd_p_mb),
      .rd_p_ptr   (rd_p_ptr),
      .rd_q_ptr   (rd_q_ptr),
      .p_read     (p_read),
      .q_read     (q_read),
      .wb_valid   (wb_valid),
      .wb_p_src   (wb_p_src),
      .wb_p_mb    (wb_p_mb),
      .wb_p_ptr   (wb_p_ptr),
      .wb_q_ptr   (wb_q_ptr),
      .wb_p_data  (wb_p_data),
      .wb_q_data  (wb_q_data),
      .wb_p_mask  (wb_p_mask),
      .wb_q_mask  (wb_q_mask),
      .left_done  (left_done),
      .top_done   (top_done),
      .ops_done   (ops_done)
  );

  // ==========================================================================
  // Row segments
  // ==========================================================================
  // The bottom macroblock of a frame pair never writes the top store, so its
  // rows leave without waiting for the top edge ops.
  ids_dbf_emit u_emit (
      .clk          (clk),
      .rst_n        (rst_n),
      .mb_start     (start_mb),
      .flush_start  (pair_end),
      .running      (state == S_RUN),
      .flushing     (state == S_FLUSH),
      .mbaff        (mbaff),
      .left_here    (left_here),
      .left_half    (left_half),
      .left_final   (left_final),
      .left_field   (left_field),
      .left_last_row(lt_last_row),
      .left_mb_x    (lt_mb_x),
      .left_y0      (lt_y0),
      .top_here     (top_here),
      .top_done     (top_done || (cur_bottom && !cur_field)),
      .cur_mb_x     (cur.mb_x),
      .cur_y0       (cur_y0),
      .left_blk     (left_blk),
      .top_blk      (top_blk),
      .done         (emit_done),
      .flush_done   (flush_done),
      .pix          (pix)
  );

endmodule
