// ============================================================================
// ids_mci_buf.sv : two-slot macroblock prediction buffer and block output
// ============================================================================

module ids_mci_buf
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    localparam int unsigned BUF_WORDS = 4
) (
    input logic clk,
    input logic rst_n,

    // Slot control
    output logic [          1:0] slot_free,
    input  logic                 open_valid,
    input  logic                 open_slot,
    input  logic [MB_ADDR_W-1:0] open_mb_addr,
    input  logic                 done_valid,
    input  logic                 done_slot,

    // Row writes by row parity, masked by 4-byte word
    input logic [1:0]                     wr_valid,
    input logic                           wr_slot,
    input logic [1:0][BUF_ROW_W-1:0]      wr_row,
    input logic [1:0][         15:0][7:0] wr_data,
    input logic [1:0][BUF_WORDS-1:0]      wr_mask,

    // Prediction blocks
    ids_pred_if.src pred
);

  // ==========================================================================
  // Banks
  // ==========================================================================
  // Bank (q, w) holds word w (bytes 4w to 4w+3) of the rows r with r mod 4 = q,
  // at address 6 * slot + r / 4. A 4x4 block, luma or chroma, covers four
  // consecutive rows from a multiple of four, so it reads every bank at one
  // address. Row port p carries rows of parity p, so it alone writes the
  // quarters q with q mod 2 = p.
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned SLOT_GROUPS = BUF_ROWS / QUARTERS;
  localparam int unsigned BANK_DEPTH = 2 * SLOT_GROUPS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [31:0] word_t;

  function automatic bank_addr_t bank_addr(input logic slot, input logic [2:0] group);
    return BANK_ADDR_W'(slot ? SLOT_GROUPS : 0) + BANK_ADDR_W'(group);
  endfunction

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_FULL    = 2'd2
  } slot_state_e;

  slot_state_e [         1:0]                state;
  logic        [         1:0][MB_ADDR_W-1:0] mb_addr;
  logic                                      out_slot;
  logic        [   BLK_W-1:0]                out_blk;
  logic                                      read_issue;
  bank_addr_t                                read_addr;
  word_t       [QUARTERS-1:0][BUF_WORDS-1:0] read_word;

  assign slot_free[0] = state[0] == SLOT_FREE;
  assign slot_free[1] = state[1] == SLOT_FREE;

  // Block rows: luma block b from row 4 * {b[3], b[1]}, Cb and Cr block k
  // from chroma row 4 * k[1]
  assign read_addr = bank_addr(
      out_slot, (out_blk < BLK_W'(16)) ? {1'b0, out_blk[3], out_blk[1]} : {2'b10, out_blk[1]}
  );

  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
    for (genvar w = 0; w < BUF_WORDS; w++) begin : g_word
      ids_ram_1r1w #(
          .WIDTH($bits(word_t)),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_valid[q%2] && wr_row[q%2][1:0] == 2'(q) && wr_mask[q%2][w]),
          .wr_addr(bank_addr(wr_slot, wr_row[q%2][BUF_ROW_W-1:2])),
          .wr_data(wr_data[q%2][4*w+:4]),
          .rd_en  (read_issue),
          .rd_addr(read_addr),
          .rd_data(read_word[q][w])
      );
    end
  end

  // ==========================================================================
  // Slot states and block reads
  // ==========================================================================
  // The bank registers hold the block on offer, and a block is read whenever
  // they are empty or their block is taken in the same cycle.
  logic                 read_advance;
  logic                 read_valid;
  logic [    BLK_W-1:0] read_blk;
  logic [MB_ADDR_W-1:0] read_mb_addr;

  assign read_advance = !read_valid || pred.ready;
  assign read_issue   = state[out_slot] == SLOT_FULL && read_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= '{SLOT_FREE, SLOT_FREE};
      out_slot   <= 1'b0;
      out_blk    <= '0;
      read_valid <= 1'b0;
    end else begin
      if (read_advance) read_valid <= read_issue;
      if (open_valid) state[open_slot] <= SLOT_FILLING;
      if (done_valid) state[done_slot] <= SLOT_FULL;
      // The slot is free once its last block is in the bank registers
      if (read_issue) begin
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

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_blk     <= out_blk;
      read_mb_addr <= mb_addr[out_slot];
    end
  end

  // ==========================================================================
  // Block assembly: luma 0 to 15 in the standard's order, Cb 16 to 19, Cr 20 to 23
  // ==========================================================================
  // Chroma rows interleave Cb and Cr, so a chroma block takes every other byte
  // of two words.
  blk_pix_t block;

  always_comb begin
    logic [1:0] bx;
    logic       cr;
    logic       half;
    bx   = {read_blk[2], read_blk[0]};
    cr   = read_blk >= BLK_W'(20);
    half = read_blk[0];
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        if (read_blk < BLK_W'(16)) block[r*4+c] = read_word[r][bx][8*c+:8];
        else block[r*4+c] = read_word[r][{half, 1'(c/2)}][8*(2*(c%2)+int'(cr))+:8];
      end
    end
  end

  assign pred.valid   = read_valid;
  assign pred.mb_addr = read_mb_addr;
  assign pred.blk     = read_blk;
  assign pred.pix     = block;

endmodule
