// ============================================================================
// ids_dbf_emit.sv : final picture rows out of the deblocking buffers
// ============================================================================

// The left macroblock, or the left pair in MBAFF, is sent once the current
// one has filtered its left edges, except the rows that the next macroblock
// row can still change. Those are sent from the rows above once the current
// macroblock or pair has filtered its top edges. Beside a frame pair the
// upper half of the left pair is final after the top macroblock and leaves
// then (left_half 1), the rest after the bottom one (left_half 2). Beside a
// field pair each macroblock finishes the left pair's picture rows of its own
// parity, so its pass takes every second row (left_split), and both passes
// hand their last rows to the line store word. The luma rows above leave
// while the chroma top edges are still filtered. A row is read from the banks
// in one cycle and taken from the bank outputs in the next, because an op may
// read those banks after it. A read is issued only when the queue has room
// for it. When the current macroblock stores the left pair, its pass goes on
// to the last rows, and the rows the line store keeps are handed to it as
// they pass.

module ids_dbf_emit
  import ids_pkg::*;
  import ids_dbf_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       mb_start,
    input  logic                       flush_start,
    input  logic                       running,
    input  logic                       flushing,
    input  logic                       mbaff,
    input  logic                       left_here,
    input  logic          [       1:0] left_half,
    input  logic                       left_split,
    input  logic                       left_parity,
    input  logic                       left_final,
    input  logic                       luma_left_final,
    input  logic                       left_busy,
    input  logic                       left_field,
    input  logic                       left_last_row,
    input  logic          [MB_X_W-1:0] left_mb_x,
    input  logic          [      11:0] left_y0,
    input  logic                       store_here,
    input  logic                       top_here,
    input  logic                       luma_top_done,
    input  logic                       top_done,
    input  logic                       top_busy,
    input  logic          [MB_X_W-1:0] cur_mb_x,
    input  logic          [      11:0] cur_y0,
    output logic                       row_rd,
    output logic                       row_top,
    output logic                       row_mb,
    output logic                       row_chroma,
    output logic          [       3:0] row_n,
    input  slice_t        [       3:0] row_data,
    output logic                       store_row,
    output logic                       store_chroma,
    output logic          [       2:0] store_n,
    output logic                       store_ready,
    output logic                       done,
    output logic                       flush_done,
           ids_pix_if.src              pix
);

  localparam int unsigned SEG_W = 1 + MB_X_W + 12 + 128 + 1;
  localparam int unsigned PIX_DEPTH = 3;

  typedef enum logic [2:0] {
    EM_WAIT,
    EM_LEFT,
    EM_TOP_WAIT,
    EM_TOP,
    EM_DONE
  } emit_e;

  // ==========================================================================
  // Row counts
  // ==========================================================================
  emit_e       emit;
  logic  [5:0] pass_row;
  logic  [5:0] pass_rows;
  logic        pass_issued;
  logic        storing;
  logic  [5:0] luma_full;
  logic  [5:0] chroma_full;
  logic  [5:0] luma_rows;
  logic  [5:0] chroma_rows;
  logic  [5:0] top_luma_rows;
  logic  [5:0] top_chroma_rows;
  logic  [5:0] luma_lo;
  logic  [5:0] luma_hi;
  logic  [5:0] luma_end;
  logic  [5:0] chroma_lo;
  logic  [5:0] chroma_hi;
  logic  [5:0] chroma_end;
  logic  [5:0] luma_count;
  logic  [5:0] chroma_count;
  logic        collect;

  always_comb begin
    if (mbaff) begin
      luma_full       = 6'd32;
      chroma_full     = 6'd16;
      top_luma_rows   = 6'd6;
      top_chroma_rows = 6'd2;
    end else begin
      luma_full       = 6'd16;
      chroma_full     = 6'd8;
      top_luma_rows   = 6'd3;
      top_chroma_rows = 6'd1;
    end
    luma_rows    = left_last_row ? luma_full : luma_full - top_luma_rows;
    chroma_rows  = left_last_row ? chroma_full : chroma_full - top_chroma_rows;
    luma_lo      = (left_half == 2'd2) ? 6'd16 : 6'd0;
    luma_hi      = (left_half == 2'd1) ? 6'd16 : luma_rows;
    chroma_lo    = (left_half == 2'd2) ? 6'd8 : 6'd0;
    chroma_hi    = (left_half == 2'd1) ? 6'd8 : chroma_rows;
    luma_end     = storing ? luma_full : luma_hi;
    chroma_end   = storing ? chroma_full : chroma_hi;
    luma_count   = left_split ? (luma_full >> 1) : luma_end - luma_lo;
    chroma_count = left_split ? (chroma_full >> 1) : chroma_end - chroma_lo;
  end

  assign storing = store_here && !flushing;
  assign collect = storing || left_split;
  assign pass_rows = (emit == EM_TOP) ? (top_luma_rows + top_chroma_rows) :
      (luma_count + chroma_count);

  // ==========================================================================
  // Row reads
  // ==========================================================================
  // A read is issued when the bank outputs are free or leave in this cycle
  logic              out_valid;
  logic              out_emit;
  logic              out_store;
  logic              out_chroma;
  logic [       2:0] out_store_n;
  logic              out_plane;
  logic [      11:0] out_y;
  logic [MB_X_W-1:0] out_mb_x;
  logic              out_last;
  logic              emit_push;
  logic              queue_room;
  logic [       1:0] pix_count;
  logic              reading;
  logic              pass_end;

  assign reading = (emit == EM_LEFT) || (emit == EM_TOP);
  assign emit_push = out_valid && out_emit;
  assign queue_room = (2'(pix_count) + 2'(emit_push)) < 2'(PIX_DEPTH);
  // Rows wait for the edge ops that change them and give way to the ops'
  // reads of their banks
  assign row_rd = reading && !pass_issued && queue_room &&
      (emit != EM_TOP || (!top_busy && (top_done || pass_row < top_luma_rows))) &&
      (emit != EM_LEFT || (!left_busy && (left_final || pass_row < luma_count)));
  assign pass_end = reading && pass_issued;

  // Row of the pass in issue, its bank request and its segment
  logic        is_emit;
  logic        is_store;
  logic        is_plane;
  logic [11:0] is_y;
  logic [ 2:0] is_store_n;

  always_comb begin
    logic [5:0] row;
    logic       mb;
    logic [3:0] mb_row;
    row        = '0;
    mb         = 1'b0;
    mb_row     = '0;
    is_emit    = 1'b1;
    is_store   = 1'b0;
    is_store_n = '0;
    row_top    = (emit == EM_TOP);
    if (emit == EM_TOP) begin
      if (pass_row < top_luma_rows) begin
        row        = 6'd8 - top_luma_rows + pass_row;
        row_chroma = 1'b0;
        is_plane   = PLANE_LUMA;
        is_y       = cur_y0 - 12'd8 + 12'(row);
      end else begin
        row        = 6'd4 - pass_rows + pass_row;
        row_chroma = 1'b1;
        is_plane   = PLANE_CHROMA;
        is_y       = {1'b0, cur_y0[11:1]} - 12'd4 + 12'(row);
      end
      mb_row = row[3:0];
    end else if (pass_row < luma_count) begin
      row = left_split ? {pass_row[4:0], left_parity} : luma_lo + pass_row;
      if (!mbaff) {mb, mb_row} = {1'b0, row[3:0]};
      else if (left_field) {mb, mb_row} = {row[0], row[4:1]};
      else {mb, mb_row} = row[4:0];
      row_chroma = 1'b0;
      is_plane   = PLANE_LUMA;
      is_y       = left_y0 + 12'(row);
      is_emit    = (row < luma_hi);
      is_store   = collect && (row >= luma_full - 6'd8);
      is_store_n = 3'(row - (luma_full - 6'd8));
    end else begin
      row = pass_row - luma_count;
      row = left_split ? {row[4:0], left_parity} : chroma_lo + row;
      if (!mbaff) {mb, mb_row} = {2'b00, row[2:0]};
      else if (left_field) {mb, mb_row} = {row[0], 1'b0, row[3:1]};
      else {mb, mb_row} = {row[3], 1'b0, row[2:0]};
      row_chroma = 1'b1;
      is_plane   = PLANE_CHROMA;
      is_y       = {1'b0, left_y0[11:1]} + 12'(row);
      is_emit    = (row < chroma_hi);
      is_store   = collect && (row >= chroma_full - 6'd4);
      is_store_n = 3'(row - (chroma_full - 6'd4));
    end
    row_mb = mb;
    row_n  = mb_row;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit        <= EM_DONE;
      pass_row    <= '0;
      pass_issued <= 1'b0;
      out_valid   <= 1'b0;
      store_ready <= 1'b0;
    end else begin
      if (row_rd) out_valid <= 1'b1;
      else out_valid <= 1'b0;

      if (row_rd) begin
        pass_row    <= pass_row + 6'd1;
        pass_issued <= (pass_row == pass_rows - 6'd1);
      end

      if (mb_start) begin
        emit        <= EM_WAIT;
        pass_row    <= '0;
        pass_issued <= 1'b0;
        store_ready <= 1'b0;
      end else if (flush_start) begin
        emit        <= EM_LEFT;
        pass_row    <= '0;
        pass_issued <= 1'b0;
      end else begin
        case (emit)
          EM_WAIT: begin
            if (running && !left_here) emit <= EM_TOP_WAIT;
            else if (running && luma_left_final) emit <= EM_LEFT;
          end
          EM_LEFT: begin
            if (pass_end) begin
              emit        <= flushing ? EM_DONE : EM_TOP_WAIT;
              pass_row    <= '0;
              pass_issued <= 1'b0;
              store_ready <= storing;
            end
          end
          // Luma rows above are final once the last luma top edge op is
          // written, chroma rows once the last chroma one is
          EM_TOP_WAIT: begin
            if (luma_top_done) emit <= top_here ? EM_TOP : EM_DONE;
          end
          EM_TOP: begin
            if (pass_end) emit <= EM_DONE;
          end
          default: emit <= emit;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_rd) begin
      out_emit    <= is_emit;
      out_store   <= is_store;
      out_chroma  <= row_chroma;
      out_store_n <= is_store_n;
      out_plane   <= is_plane;
      out_y       <= is_y;
      out_mb_x    <= (emit == EM_TOP) ? cur_mb_x : left_mb_x;
      out_last    <= flushing && (pass_row == pass_rows - 6'd1);
    end
  end

  assign store_row    = out_valid && out_store;
  assign store_chroma = out_chroma;
  assign store_n      = out_store_n;
  assign flush_done   = flushing && emit_push && out_last;
  assign done         = (emit == EM_DONE);

  // ==========================================================================
  // Segment contents, NV12 chroma with Cb first
  // ==========================================================================
  blk_pix_t seg_data;

  always_comb begin
    for (int k = 0; k < 16; k++) seg_data[k] = row_data[k/4][k%4];
    if (out_chroma) begin
      for (int k = 0; k < 8; k++) begin
        seg_data[2*k]   = row_data[k/4][k%4];
        seg_data[2*k+1] = row_data[2+k/4][k%4];
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  logic [SEG_W-1:0] pix_data;
  logic             pix_plane;

  // The read waits for room, so the push always finds it
  /* verilator lint_off UNUSEDSIGNAL */
  logic             pix_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ids_fifo #(
      .WIDTH(SEG_W),
      .DEPTH(PIX_DEPTH)
  ) u_pix_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_push),
      .in_ready (pix_in_ready),
      .in_data  ({out_plane, out_mb_x, out_y, seg_data, out_last}),
      .out_valid(pix.valid),
      .out_ready(pix.ready),
      .out_data (pix_data),
      .count    (pix_count)
  );

  assign {pix_plane, pix.mb_x, pix.y, pix.data, pix.last} = pix_data;
  assign pix.plane = plane_e'(pix_plane);

endmodule
