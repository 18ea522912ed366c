// ============================================================================
// ids_line_store.sv : column-addressed line store with spill window
// ============================================================================

module ids_line_store
  import ids_pkg::*;
#(
    parameter int unsigned WIDTH     = 64,
    parameter bit          SMALL     = 1'b0,
    parameter bit          PAIR_ROWS = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           pic_start,
    input  logic              [  MB_X_W:0] width,
    input  logic                           wr_en,
    input  logic              [  MB_X_W:0] wr_col,
    input  logic              [ WIDTH-1:0] wr_data,
    output logic                           wr_ready,
    input  logic                           rd_en,
    input  logic              [MB_Y_W-1:0] rd_row,
    input  logic              [  MB_X_W:0] rd_col,
    output logic              [ WIDTH-1:0] rd_data,
    output logic                           rd_ready,
           ids_spill_if.store              spill
);

  localparam int unsigned COLS = line_store_mbs(SMALL);
  localparam int unsigned WIN_W = $clog2(COLS);
  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned REC_BEATS = (WIDTH + BEAT_W - 1) / BEAT_W;
  localparam int unsigned REC_W = REC_BEATS * BEAT_W;
  localparam int unsigned PUT_RECS = spill_burst_cols(REC_BEATS);
  localparam int unsigned PUT_CNT_W = $clog2(PUT_RECS + 1);
  localparam int unsigned BEAT_CNT_W = $clog2(REC_BEATS + 1);

  assign spill.rec_beats = 5'(REC_BEATS);
  assign spill.pair_rows = PAIR_ROWS;

  if (SMALL) begin : g_window
    // ========================================================================
    // Mode
    // ========================================================================
    // A picture wider than the window keeps only the columns around the
    // current position on chip. Every record is spilled and comes back in
    // write order ahead of the row below.
    logic spill_on;
    assign spill_on = (width > (MB_X_W + 1)'(COLS));

    // ========================================================================
    // Window RAM
    // ========================================================================
    logic             ram_wr;
    logic [WIN_W-1:0] ram_wr_addr;
    logic [WIDTH-1:0] ram_wr_data;
    logic [WIN_W-1:0] ram_rd_addr;
    logic [WIN_W-1:0] read_slot;
    logic             fill_rec;
    logic [WIN_W-1:0] fill_slot;
    logic [REC_W-1:0] fill_asm;
    logic [REC_W-1:0] fill_full;

    assign ram_wr      = spill_on ? fill_rec : wr_en;
    assign ram_wr_addr = spill_on ? fill_slot : WIN_W'(wr_col);
    assign ram_wr_data = spill_on ? fill_full[WIDTH-1:0] : wr_data;
    assign ram_rd_addr = spill_on ? read_slot : WIN_W'(rd_col);

    ids_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(COLS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data),
        .rd_en  (rd_en),
        .rd_addr(ram_rd_addr),
        .rd_data(rd_data)
    );

    // ========================================================================
    // Fill assembly
    // ========================================================================
    logic [BEAT_CNT_W-1:0] fill_beat;
    logic [      MB_X_W:0] fill_col;
    logic [    MB_Y_W-1:0] fill_row;
    logic                  fill_wrap;

    assign fill_rec  = spill.fill_valid && (fill_beat == BEAT_CNT_W'(REC_BEATS - 1));
    assign fill_wrap = (fill_col + 1'b1 == width);

    always_comb begin
      fill_full = fill_asm;
      fill_full[BEAT_W*fill_beat+:BEAT_W] = spill.fill_data;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || pic_start) begin
        fill_beat <= '0;
        fill_col  <= '0;
        fill_row  <= '0;
        fill_slot <= '0;
      end else if (spill.fill_valid) begin
        if (fill_rec) begin
          fill_beat <= '0;
          fill_slot <= fill_slot + 1'b1;
          fill_col  <= fill_wrap ? '0 : fill_col + 1'b1;
          if (fill_wrap) fill_row <= fill_row + 1'b1;
        end else begin
          fill_beat <= fill_beat + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (spill.fill_valid) fill_asm <= fill_full;
    end

    // ========================================================================
    // Read position
    // ========================================================================
    // The record above column c sits (fill position - its position) slots
    // behind the fill slot, and the fill position is in the row above the
    // reader or in the reader's own row.
    logic fill_in_row;
    logic present;

    assign fill_in_row = (fill_row == rd_row);
    assign read_slot = fill_slot - WIN_W'(fill_col) + WIN_W'(rd_col) -
        (fill_in_row ? WIN_W'(width) : '0);
    assign present = (fill_row >= rd_row) || ((fill_row + 1'b1 == rd_row) && (rd_col < fill_col));
    assign rd_ready = !spill_on || (rd_row == '0) || (rd_col >= width) || present;

    // ========================================================================
    // Slot release
    // ========================================================================
    // Writing column c of a row ends every read of the row above up to c.
    logic [MB_X_W:0] wr_pos;
    logic            first_row;

    always_ff @(posedge clk) begin
      if (!rst_n || pic_start) begin
        wr_pos    <= '0;
        first_row <= 1'b1;
      end else if (wr_en && spill_on) begin
        if (wr_pos + 1'b1 == width) begin
          wr_pos    <= '0;
          first_row <= 1'b0;
        end else begin
          wr_pos <= wr_pos + 1'b1;
        end
      end
    end

    assign spill.slot_free = wr_en && spill_on && !first_row;

    // ========================================================================
    // Put queue
    // ========================================================================
    logic [     REC_W-1:0] put_head;
    logic                  put_head_valid;
    logic                  put_pop;
    logic                  put_room;
    logic [BEAT_CNT_W-1:0] put_beat;
    logic [ PUT_CNT_W-1:0] put_count;

    ids_fifo #(
        .WIDTH(REC_W),
        .DEPTH(PUT_RECS)
    ) u_put (
        .clk      (clk),
        .rst_n    (rst_n && !pic_start),
        .in_valid (wr_en && spill_on),
        .in_ready (put_room),
        .in_data  (REC_W'(wr_data)),
        .out_valid(put_head_valid),
        .out_ready(put_pop),
        .out_data (put_head),
        .count    (put_count)
    );

    assign wr_ready = !spill_on || put_room;
    assign spill.put_valid = put_head_valid;
    assign spill.put_data = put_head[BEAT_W*put_beat+:BEAT_W];
    assign spill.put_recs = 5'(put_count);
    assign put_pop = put_head_valid && spill.put_ready && (put_beat == BEAT_CNT_W'(REC_BEATS - 1));

    always_ff @(posedge clk) begin
      if (!rst_n || pic_start) put_beat <= '0;
      else if (put_head_valid && spill.put_ready) put_beat <= put_pop ? '0 : put_beat + 1'b1;
    end

    logic unused;
    assign unused = ^{wr_col[MB_X_W:WIN_W], rd_col[MB_X_W:WIN_W]};
  end else begin : g_ram
    // ========================================================================
    // Full-width RAM
    // ========================================================================
    ids_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(COLS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(WIN_W'(wr_col)),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(WIN_W'(rd_col)),
        .rd_data(rd_data)
    );

    assign wr_ready        = 1'b1;
    assign rd_ready        = 1'b1;
    assign spill.put_valid = 1'b0;
    assign spill.put_data  = '0;
    assign spill.put_recs  = '0;
    assign spill.slot_free = 1'b0;

    logic unused;
    assign unused = ^{pic_start, width, rd_row, wr_col[MB_X_W], rd_col[MB_X_W], spill.put_ready,
                      spill.fill_valid, spill.fill_data, rst_n};
  end

endmodule
