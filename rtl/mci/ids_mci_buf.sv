// ============================================================================
// ids_mci_buf.sv : two-slot macroblock prediction buffer and block output
// ============================================================================

module ids_mci_buf
  import ids_pkg::*;
  import ids_mci_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot control
    output logic [          1:0] slot_free,
    input  logic                 open_valid,
    input  logic                 open_slot,
    input  logic [MB_ADDR_W-1:0] open_mb_addr,
    input  logic                 done_valid,
    input  logic                 done_slot,

    // Row writes
    input logic [1:0]                     wr_valid,
    input logic                           wr_slot,
    input logic [1:0][BUF_ROW_W-1:0]      wr_row,
    input logic [1:0][         15:0][7:0] wr_data,
    input logic [1:0][         15:0]      wr_mask,

    // Prediction blocks
    ids_pred_if.src pred
);

  localparam int unsigned OUT_W = MB_ADDR_W + BLK_W + $bits(blk_pix_t);

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_FULL    = 2'd2
  } slot_state_e;

  typedef logic [BUF_ROWS-1:0][15:0][7:0] slot_pix_t;

  slot_state_e [      1:0]                state;
  logic        [      1:0][MB_ADDR_W-1:0] mb_addr;
  slot_pix_t   [      1:0]                pix;
  logic                                   out_slot;
  logic        [BLK_W-1:0]                out_blk;
  logic                                   out_push;
  logic                                   out_ready;

  assign slot_free[0] = state[0] == SLOT_FREE;
  assign slot_free[1] = state[1] == SLOT_FREE;

  // ==========================================================================
  // Storage, one register file a slot
  // ==========================================================================
  for (genvar s = 0; s < 2; s++) begin : g_slot
    slot_pix_t store;

    always_ff @(posedge clk) begin
      for (int p = 0; p < 2; p++) begin
        if (wr_valid[p] && wr_slot == 1'(s)) begin
          for (int b = 0; b < 16; b++) begin
            if (wr_mask[p][b]) store[wr_row[p]][b] <= wr_data[p][b];
          end
        end
      end
    end

    assign pix[s] = store;
  end

  // ==========================================================================
  // Slot states
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= '{SLOT_FREE, SLOT_FREE};
      out_slot <= 1'b0;
      out_blk  <= '0;
    end else begin
      if (open_valid) state[open_slot] <= SLOT_FILLING;
      if (done_valid) state[done_slot] <= SLOT_FULL;
      if (out_push) begin
        if (out_blk == BLK_W'(23)) begin
          out_blk         <= '0;
          out_slot        <= !out_slot;
          state[out_slot] <= SLOT_FREE;
        end else begin
          out_blk <= out_blk + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid) mb_addr[open_slot] <= open_mb_addr;
  end

  // ==========================================================================
  // Block output: luma 0 to 15 in the standard's order, Cb 16 to 19, Cr 20 to 23
  // ==========================================================================
  blk_pix_t block;

  always_comb begin
    slot_pix_t       src;
    logic      [1:0] bx;
    logic      [1:0] by;
    logic            cr;
    logic      [1:0] k;
    src = pix[out_slot];
    bx  = {out_blk[2], out_blk[0]};
    by  = {out_blk[3], out_blk[1]};
    cr  = out_blk >= BLK_W'(20);
    k   = 2'(out_blk - (cr ? BLK_W'(20) : BLK_W'(16)));
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        if (out_blk < BLK_W'(16)) block[r*4+c] = src[{1'b0, by, 2'(r)}][{bx, 2'(c)}];
        else block[r*4+c] = src[5'd16+{2'b00, k[1], 2'(r)}][{k[0], 2'(c), cr}];
      end
    end
  end

  assign out_push = state[out_slot] == SLOT_FULL && out_ready;

  logic [OUT_W-1:0] out_data;

  // The push checks in_ready, not the count
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ids_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  ({mb_addr[out_slot], out_blk, block}),
      .out_valid(pred.valid),
      .out_ready(pred.ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign pred.mb_addr = out_data[OUT_W-1-:MB_ADDR_W];
  assign pred.blk     = out_data[$bits(blk_pix_t)+:BLK_W];
  assign pred.pix     = out_data[$bits(blk_pix_t)-1:0];

endmodule
