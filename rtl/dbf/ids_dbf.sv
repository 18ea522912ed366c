// ============================================================================
// ids_dbf.sv : deblocking filter with adjacent memory and write-back rows
// ============================================================================

// Reconstructed blocks are written straight into a slot of the sample banks.
// Slots are taken in macroblock order and play the current, pair and left
// roles through role pointers, so no buffer is copied. The rows above come
// from the line store. Blocks hold a macroblock's own rows, so a field
// macroblock keeps its field lines together.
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

  // Macroblocks received ahead of the one in the filter. Slots in use span
  // the left pair up to the last one received, at most 4 + RX_AHEAD of 16.
  localparam logic [MB_SLOT_W-1:0] RX_AHEAD = MB_SLOT_W'(3);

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
  // Slot n of the picture holds its macroblock n mod 16. Reception waits
  // while a write-back enters the half of the group its block fills.
  state_e                    state;
  dbf_info_t                 rx_info;
  logic                      rx_info_valid;
  logic      [MB_SLOT_W-1:0] rx_slot;
  logic      [          4:0] rx_blk;
  logic      [MB_SLOT_W-1:0] run_slot;
  logic                      rx_free;
  logic                      rx_wr;
  logic                      start_mb;
  logic                      mbaff;
  logic                      flush_done;

  assign info.ready = !rx_info_valid;
  assign recon.ready = (state != S_FLUSH) && (MB_SLOT_W'(rx_slot - run_slot) < RX_AHEAD) && rx_free;
  assign rx_wr = recon.valid && recon.ready;

  // Stable for the whole picture
  always_ff @(posedge clk) mbaff <= pic.params.mbaff;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_info_valid <= 1'b0;
      rx_slot       <= '0;
      rx_blk        <= '0;
      run_slot      <= '0;
    end else begin
      if (info.valid && info.ready) rx_info_valid <= 1'b1;
      else if (start_mb) rx_info_valid <= 1'b0;

      if (rx_wr) begin
        rx_blk <= (rx_blk == 5'(NUM_BLKS - 1)) ? '0 : rx_blk + 5'd1;
        if (rx_blk == 5'(NUM_BLKS - 1)) rx_slot <= rx_slot + 1'b1;
      end
      if (start_mb) run_slot <= run_slot + 1'b1;
      if (flush_done) begin
        rx_slot  <= '0;
        run_slot <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (info.valid && info.ready) rx_info <= info.info;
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
  logic                         left_done;
  logic                         luma_left_done;
  logic                         left_here;
  logic                         ls_here;
  logic      [             1:0] left_half;
  logic                         left_split;
  logic                         left_final;
  logic                         top_here;
  logic                         has_top;
  logic      [      MB_Y_W-1:0] pair_row;
  logic                         ls_written;
  logic                         top_done;
  logic                         luma_top_done;
  logic                         ops_done;
  logic                         mb_done;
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
  logic      [128*TOP_BLKS-1:0] word_rows;
  logic                         top_bypass;
  logic                         top_ready;
  logic                         store_ready;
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
  assign start_mb = (state == S_IDLE) && rx_info_valid && (rx_slot != run_slot) && ls_rd_ready;
  assign new_pair = start_mb && !rx_bottom;
  assign pair_end = mb_done && cur.last;
  assign mb_done = (state == S_RUN) && ops_done && emit_done && (ls_written || !ls_here);
  assign lt_last_row = ({1'b0, lt_mb_y} == last_row_y);
  assign lt_y0 = mbaff ? 12'({lt_mb_y >> 1, 5'd0}) : 12'({lt_mb_y, 4'd0});
  assign cur_y0 = mbaff ? 12'({cur.mb_y >> 1, 5'd0}) : 12'({cur.mb_y, 4'd0});

  // The left pair is stored by the bottom macroblock, or by the top one when
  // the pair starts a row and the left pair ended the row above. Each
  // macroblock of a pair sends the part of the left pair it filtered: the
  // upper or lower half beside a frame pair, the rows of its own parity
  // beside a field pair.
  assign ls_here = lt_valid && (!mbaff || ((cur.mb_x == '0) ? !cur.bottom : cur.bottom));
  assign left_here = ls_here || (lt_valid && mbaff && cur.mb_x != '0);
  assign left_half = (!mbaff || state == S_FLUSH || cur.mb_x == '0 || cur.field) ? 2'd0 :
      (cur.bottom ? 2'd2 : 2'd1);
  assign left_split = mbaff && (state != S_FLUSH) && (cur.mb_x != '0) && cur.field;
  assign left_final = (cur.mb_x == '0) || left_done;
  assign top_here = mbaff ? (cur.bottom && pair_row != '0) : (cur.mb_y != '0);
  assign has_top = cur_field ? (pair_row != '0) : (cur_bottom || pair_row != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= S_IDLE;
      first_mb  <= 1'b1;
      lt_valid  <= 1'b0;
      run_first <= 1'b0;
    end else begin
      run_first <= start_mb;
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
        first_mb <= 1'b0;
        if (!rx_bottom) lt_valid <= !first_mb;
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

  // ==========================================================================
  // Role pointers
  // ==========================================================================
  // After a picture the slots before slot 0 (group 1 in both frame kinds)
  // stand in for the absent left macroblock, so its dropped reads could not
  // meet the first macroblock's group either.
  logic [MB_SLOT_W-1:0]                cur_slot;
  logic [MB_SLOT_W-1:0]                pair_slot;
  logic [          1:0][MB_SLOT_W-1:0] left_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || flush_done) begin
      cur_slot  <= MB_SLOT_W'(15);
      pair_slot <= MB_SLOT_W'(14);
    end else if (start_mb) begin
      cur_slot <= run_slot;
      if (rx_bottom) pair_slot <= cur_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (new_pair || pair_end) begin
      left_slot[0] <= mbaff ? pair_slot : cur_slot;
      left_slot[1] <= cur_slot;
    end
  end

  // ==========================================================================
  // Sample banks
  // ==========================================================================
  logic              rd_valid;
  logic              rd_p_en;
  logic              top_reading;
  logic              left_reading;
  logic              wb_valid;
  logic   [1:0]      wb_p_src;
  logic              wb_p_mb;
  logic   [3:0][6:0] wb_p_ptr;
  logic   [3:0][6:0] wb_q_ptr;
  slice_t [3:0]      wb_p_data;
  slice_t [3:0]      wb_q_data;
  logic   [3:0]      wb_p_en;
  logic   [3:0]      wb_q_en;
  blk_t              p_read;
  blk_t              q_read;
  logic   [1:0]      rd_p_src;
  logic              rd_p_mb;
  logic   [3:0][6:0] rd_p_ptr;
  logic   [3:0][6:0] rd_q_ptr;
  logic              row_rd;
  logic              row_top;
  logic              row_mb;
  logic              row_chroma;
  logic   [3:0]      row_n;
  slice_t [3:0]      row_data;
  logic              store_row;
  logic              store_chroma;
  logic   [2:0]      store_n;

  ids_dbf_buf u_buf (
      .clk       (clk),
      .mbaff     (mbaff),
      .left_slot (left_slot),
      .cur_slot  (cur_slot),
      .pair_slot (pair_slot),
      .rx_wr     (rx_wr),
      .rx_slot   (rx_slot),
      .rx_blk    (rx_blk),
      .rx_data   (recon.pix),
      .rx_free   (rx_free),
      .top_load  (top_load || top_bypass),
      .top_data  (top_bypass ? word_rows : top_data),
      .rd_valid  (rd_valid),
      .rd_p_en   (rd_p_en),
      .rd_p_src  (rd_p_src),
      .rd_p_mb   (rd_p_mb),
      .rd_p_ptr  (rd_p_ptr),
      .rd_q_ptr  (rd_q_ptr),
      .p_read    (p_read),
      .q_read    (q_read),
      .wb_valid  (wb_valid),
      .wb_p_src  (wb_p_src),
      .wb_p_mb   (wb_p_mb),
      .wb_p_ptr  (wb_p_ptr),
      .wb_q_ptr  (wb_q_ptr),
      .wb_p_data (wb_p_data),
      .wb_q_data (wb_q_data),
      .wb_p_en   (wb_p_en),
      .wb_q_en   (wb_q_en),
      .row_rd    (row_rd),
      .row_top   (row_top),
      .row_mb    (row_mb),
      .row_chroma(row_chroma),
      .row_n     (row_n),
      .row_data  (row_data)
  );

  // A one-column picture stores the pair above in the column it reads, so
  // the rows above are loaded again from the word register once it is
  // written, and the horizontal edges wait for them.
  assign top_bypass = ls_wr_en && (lt_mb_x == cur.mb_x);

  always_ff @(posedge clk) begin
    if (!rst_n || (start_mb && !rx_bottom)) top_ready <= 1'b0;
    else if ((top_load && !(ls_here && lt_mb_x == cur.mb_x)) || top_bypass) top_ready <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (top_bypass) top_par <= lt_bottom;
    else if (top_load) top_par <= top_bottom;
  end

  // ==========================================================================
  // Line store of pending rows
  // ==========================================================================
  // A left pair is written once its rows have passed the word register in the
  // left pass. The top word is ready before start_mb and stays so until it is
  // read in the next cycle.
  assign ls_rd_en   = run_first && !cur_bottom;
  assign ls_rd_addr = run_first ? (MB_X_W + 1)'(cur.mb_x) : (MB_X_W + 1)'(rx_info.mb_x);
  assign ls_rd_row  = run_first ? pair_row : (mbaff ? (rx_info.mb_y >> 1) : rx_info.mb_y);
  assign ls_wr_addr = (MB_X_W + 1)'(lt_mb_x);
  assign ls_wr_en   = (state == S_RUN) && ls_here && !ls_written && store_ready && ls_wr_ready;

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
      .row_valid  (store_row),
      .row_chroma (store_chroma),
      .row_n      (store_n),
      .row_data   (row_data),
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
      .word_rows  (word_rows),
      .spill      (spill)
  );

  // ==========================================================================
  // Edge ops
  // ==========================================================================
  // Ops start in the cycle after start_mb. The rows above are loaded one
  // cycle later, long before the first horizontal edge.
  ids_dbf_edge #(
      .LINES(LINES)
  ) u_edge (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_mb      (start_mb),
      .run           (state == S_RUN),
      .mbaff         (mbaff),
      .cur           (cur),
      .cur_field     (cur_field),
      .cur_bottom    (cur_bottom),
      .left_field    (left_field),
      .above_field   (above_field),
      .has_top       (has_top),
      .top_ready     (top_ready),
      .left_par      (left_par),
      .top_par       (top_par),
      .pair_bottom   (pair_bottom),
      .cb_offset     (pic.params.chroma_qp_index_offset),
      .cr_offset     (pic.params.second_chroma_qp_index_offset),
      .rd_valid      (rd_valid),
      .top_reading   (top_reading),
      .left_reading  (left_reading),
      .rd_p_en       (rd_p_en),
      .rd_p_src      (rd_p_src),
      .rd_p_mb       (rd_p_mb),
      .rd_p_ptr      (rd_p_ptr),
      .rd_q_ptr      (rd_q_ptr),
      .p_read        (p_read),
      .q_read        (q_read),
      .wb_valid      (wb_valid),
      .wb_p_src      (wb_p_src),
      .wb_p_mb       (wb_p_mb),
      .wb_p_ptr      (wb_p_ptr),
      .wb_q_ptr      (wb_q_ptr),
      .wb_p_data     (wb_p_data),
      .wb_q_data     (wb_q_data),
      .wb_p_en       (wb_p_en),
      .wb_q_en       (wb_q_en),
      .luma_left_done(luma_left_done),
      .left_done     (left_done),
      .luma_top_done (luma_top_done),
      .top_done      (top_done),
      .ops_done      (ops_done)
  );

  // ==========================================================================
  // Row segments
  // ==========================================================================
  // The bottom macroblock of a frame pair never writes the top store, so its
  // rows leave without waiting for the top edge ops.
  ids_dbf_emit u_emit (
      .clk            (clk),
      .rst_n          (rst_n),
      .mb_start       (start_mb),
      .flush_start    (pair_end),
      .running        (state == S_RUN),
      .flushing       (state == S_FLUSH),
      .mbaff          (mbaff),
      .left_here      (left_here),
      .left_half      (left_half),
      .left_split     (left_split),
      .left_parity    (cur.bottom),
      .left_final     (left_final),
      .luma_left_final((cur.mb_x == '0) || luma_left_done),
      .left_busy      (left_reading),
      .left_field     (left_field),
      .left_last_row  (lt_last_row),
      .left_mb_x      (lt_mb_x),
      .left_y0        (lt_y0),
      .top_here       (top_here),
      .luma_top_done  (luma_top_done || (cur_bottom && !cur_field)),
      .top_done       (top_done || (cur_bottom && !cur_field)),
      .top_busy       (top_reading),
      .store_here     (ls_here && (state == S_RUN)),
      .cur_mb_x       (cur.mb_x),
      .cur_y0         (cur_y0),
      .row_rd         (row_rd),
      .row_top        (row_top),
      .row_mb         (row_mb),
      .row_chroma     (row_chroma),
      .row_n          (row_n),
      .row_data       (row_data),
      .store_row      (store_row),
      .store_chroma   (store_chroma),
      .store_n        (store_n),
      .store_ready    (store_ready),
      .done           (emit_done),
      .flush_done     (flush_done),
      .pix            (pix)
  );

endmodule
