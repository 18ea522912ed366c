// ============================================================================
// ids_dbf_emit.sv : final picture rows out of the deblocking buffers
// ============================================================================

// The left macroblock, or the left pair in MBAFF, is sent once the current
// one has filtered its left edges, except the rows that the next macroblock
// row can still change. Those are sent from the top store once the current
// macroblock or pair has filtered its top edges. Rows go out in picture
// order, so a field pair leaves with its two macroblocks interleaved. Beside
// a frame pair the upper half of the left pair is final after the top
// macroblock and leaves then (left_half 1), the rest after the bottom one
// (left_half 2).
module ids_dbf_emit
  import ids_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             mb_start,
    input  logic                             flush_start,
    input  logic                             running,
    input  logic                             flushing,
    input  logic                             mbaff,
    input  logic                             left_here,
    input  logic          [       1:0]       left_half,
    input  logic                             left_final,
    input  logic                             left_field,
    input  logic                             left_last_row,
    input  logic          [MB_X_W-1:0]       left_mb_x,
    input  logic          [      11:0]       left_y0,
    input  logic                             top_here,
    input  logic                             top_done,
    input  logic          [MB_X_W-1:0]       cur_mb_x,
    input  logic          [      11:0]       cur_y0,
    input  blk_pix_t      [       1:0][23:0] left_blk,
    input  blk_pix_t      [      11:0]       top_blk,
    output logic                             done,
    output logic                             flush_done,
           ids_pix_if.src                    pix
);

  localparam int unsigned SEG_W = 1 + MB_X_W + 12 + 128 + 1;

  typedef enum logic [2:0] {
    EM_WAIT,
    EM_LEFT,
    EM_TOP_WAIT,
    EM_TOP,
    EM_DONE
  } emit_e;

  function automatic logic [4:0] luma_blk(input logic [1:0] bx, input logic [1:0] by);
    return {1'b0, by[1], bx[1], by[0], bx[0]};
  endfunction

  // ==========================================================================
  // Row counts
  // ==========================================================================
  emit_e       emit;
  logic  [5:0] emit_row;
  logic  [5:0] luma_rows;
  logic  [5:0] chroma_rows;
  logic  [5:0] top_luma_rows;
  logic  [5:0] emit_rows;
  logic        emit_last_row;
  logic        emit_ready;
  logic        emit_push;

  logic  [5:0] luma_lo;
  logic  [5:0] luma_hi;
  logic  [5:0] chroma_lo;
  logic  [5:0] chroma_hi;
  logic  [5:0] luma_count;

  always_comb begin
    if (mbaff) begin
      luma_rows     = left_last_row ? 6'd32 : 6'd26;
      chroma_rows   = left_last_row ? 6'd16 : 6'd14;
      top_luma_rows = 6'd6;
    end else begin
      luma_rows     = left_last_row ? 6'd16 : 6'd13;
      chroma_rows   = left_last_row ? 6'd8 : 6'd7;
      top_luma_rows = 6'd3;
    end
    luma_lo    = (left_half == 2'd2) ? 6'd16 : 6'd0;
    luma_hi    = (left_half == 2'd1) ? 6'd16 : luma_rows;
    chroma_lo  = (left_half == 2'd2) ? 6'd8 : 6'd0;
    chroma_hi  = (left_half == 2'd1) ? 6'd8 : chroma_rows;
    luma_count = luma_hi - luma_lo;
  end

  assign emit_rows = (emit == EM_TOP) ? (top_luma_rows + (mbaff ? 6'd2 : 6'd1)) :
      (luma_count + chroma_hi - chroma_lo);
  assign emit_last_row = (emit_row == emit_rows - 6'd1);
  assign emit_push = emit_ready && ((emit == EM_LEFT) || (emit == EM_TOP));
  assign flush_done = flushing && emit_push && emit_last_row;
  assign done = (emit == EM_DONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit     <= EM_DONE;
      emit_row <= '0;
    end else if (mb_start) begin
      emit     <= EM_WAIT;
      emit_row <= '0;
    end else if (flush_start) begin
      emit     <= EM_LEFT;
      emit_row <= '0;
    end else begin
      case (emit)
        EM_WAIT: begin
          if (running && !left_here) emit <= EM_TOP_WAIT;
          else if (running && left_final) emit <= EM_LEFT;
        end
        EM_LEFT: begin
          if (emit_push) begin
            emit_row <= emit_last_row ? '0 : emit_row + 6'd1;
            if (emit_last_row) emit <= flushing ? EM_DONE : EM_TOP_WAIT;
          end
        end
        // The rows above are final once the last top edge op is written
        EM_TOP_WAIT: begin
          if (top_done) emit <= top_here ? EM_TOP : EM_DONE;
        end
        EM_TOP: begin
          if (emit_push) begin
            emit_row <= emit_last_row ? '0 : emit_row + 6'd1;
            if (emit_last_row) emit <= EM_DONE;
          end
        end
        default: emit <= emit;
      endcase
    end
  end

  // ==========================================================================
  // Segment contents, NV12 chroma with Cb first
  // ==========================================================================
  logic                  seg_plane;
  logic     [      11:0] seg_y;
  logic     [MB_X_W-1:0] seg_mb_x;
  blk_pix_t              seg_data;
  logic                  seg_last;

  always_comb begin
    logic [5:0] row;
    logic [2:0] top_row;
    logic       mb;
    logic [3:0] mb_row;
    row      = '0;
    top_row  = '0;
    mb       = 1'b0;
    mb_row   = '0;
    seg_data = '0;
    seg_last = flushing && emit_last_row;
    if (emit == EM_TOP) begin
      seg_mb_x = cur_mb_x;
      if (emit_row < top_luma_rows) begin
        top_row   = 3'(6'd8 - top_luma_rows + emit_row);
        seg_plane = PLANE_LUMA;
        seg_y     = cur_y0 - 12'd8 + 12'(top_row);
        for (int k = 0; k < 16; k++)
        seg_data[k] = top_blk[{top_row[2], 2'(k/4)}][{top_row[1:0], 2'(k%4)}];
      end else begin
        top_row   = 3'(6'd4 - emit_rows + emit_row);
        seg_plane = PLANE_CHROMA;
        seg_y     = {1'b0, cur_y0[11:1]} - 12'd4 + 12'(top_row);
        for (int k = 0; k < 8; k++) begin
          seg_data[2*k]   = top_blk[8+k/4][{top_row[1:0], 2'(k%4)}];
          seg_data[2*k+1] = top_blk[10+k/4][{top_row[1:0], 2'(k%4)}];
        end
      end
    end else begin
      seg_mb_x = left_mb_x;
      if (emit_row < luma_count) begin
        row = luma_lo + emit_row;
        if (!mbaff) {mb, mb_row} = {1'b0, row[3:0]};
        else if (left_field) {mb, mb_row} = {row[0], row[4:1]};
        else {mb, mb_row} = row[4:0];
        seg_plane = PLANE_LUMA;
        seg_y     = left_y0 + 12'(row);
        for (int k = 0; k < 16; k++) begin
          seg_data[k] = left_blk[mb][luma_blk(2'(k/4), mb_row[3:2])][{mb_row[1:0], 2'(k%4)}];
        end
      end else begin
        row = chroma_lo + emit_row - luma_count;
        if (!mbaff) {mb, mb_row} = {2'b00, row[2:0]};
        else if (left_field) {mb, mb_row} = {row[0], 1'b0, row[3:1]};
        else {mb, mb_row} = {row[3], 1'b0, row[2:0]};
        seg_plane = PLANE_CHROMA;
        seg_y     = {1'b0, left_y0[11:1]} + 12'(row);
        for (int k = 0; k < 8; k++) begin
          seg_data[2*k]   = left_blk[mb][16+2*mb_row[2]+k/4][{mb_row[1:0], 2'(k%4)}];
          seg_data[2*k+1] = left_blk[mb][20+2*mb_row[2]+k/4][{mb_row[1:0], 2'(k%4)}];
        end
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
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
