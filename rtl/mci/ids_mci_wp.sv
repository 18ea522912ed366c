// ============================================================================
// ids_mci_wp.sv : bi-prediction averaging and weighted sample prediction
// ============================================================================

module ids_mci_wp
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    parameter  bit          SMALL     = 1'b0,
    localparam int unsigned LANES     = mci_pixels(SMALL),
    localparam int unsigned BUF_WORDS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input step_t                  in_step,
    input logic  [LANES-1:0]      in_lane,
    input logic  [LANES-1:0][7:0] in_pix,

    // Row writes into the prediction buffer by row parity, masked by 4-byte word
    output logic [1:0]                     wr_valid,
    output logic                           wr_slot,
    output logic [1:0][BUF_ROW_W-1:0]      wr_row,
    output logic [1:0][         15:0][7:0] wr_data,
    output logic [1:0][BUF_WORDS-1:0]      wr_mask,
    output logic                           done_valid,
    output logic                           done_slot
);

  // ==========================================================================
  // Columns and first-list banks
  // ==========================================================================
  // Byte b of buffer row r sits in column (b + SKEW * (r mod 2)) mod LANES,
  // and each column has its own lane and bank. Odd rows are skewed by half
  // the lanes because the large build's two lane halves cover the same bytes
  // of two adjacent rows, which would otherwise need two addresses of one
  // bank. The small build's four lanes cover one 4-byte word of a row, so the
  // word is part of its bank address.
  localparam int unsigned QUADS = LANES / 4;
  localparam int unsigned HALF = LANES / 2;
  localparam int unsigned SKEW = 4 * (QUADS / 2);
  localparam int unsigned LANE_WORDS = 16 / LANES;
  localparam int unsigned BANK_DEPTH = BUF_ROWS * LANE_WORDS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // Rotation of a step in lane quads
  function automatic logic [1:0] rotation(input logic [1:0] x4, input logic row_odd);
    return 2'((int'(x4) + (QUADS / 2) * int'(row_odd)) % QUADS);
  endfunction

  // Lane-wide word of the buffer row that a small-build step covers
  function automatic logic [1:0] lane_word(input logic [1:0] x4, input logic [1:0] chunk);
    return 2'((int'(x4) + int'(chunk)) % LANE_WORDS);
  endfunction

  function automatic bank_addr_t bank_addr(input logic [BUF_ROW_W-1:0] row, input logic [1:0] word);
    return BANK_ADDR_W'(int'(row) * LANE_WORDS + int'(word) % LANE_WORDS);
  endfunction

  // ==========================================================================
  // Rotation into columns
  // ==========================================================================
  logic       [      1:0]      in_rotation;
  logic       [      1:0]      in_word;
  logic       [LANES-1:0]      in_col_lane;
  logic       [LANES-1:0]      in_col_group;
  logic       [LANES-1:0][7:0] in_col_pix;
  bank_addr_t [LANES-1:0]      in_col_addr;

  assign in_rotation = rotation(in_step.xbase[3:2], in_step.group_row[0][0]);
  assign in_word     = lane_word(in_step.xbase[3:2], in_step.chunk);

  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      in_col_lane[c]  = 1'b0;
      in_col_group[c] = 1'b0;
      in_col_pix[c]   = '0;
      for (int q = 0; q < QUADS; q++) begin
        if (in_rotation == 2'(q)) begin
          in_col_lane[c]  = in_lane[(c+LANES-4*q)%LANES];
          in_col_pix[c]   = in_pix[(c+LANES-4*q)%LANES];
          in_col_group[c] = in_step.group_valid[1] && (c + LANES - 4 * q) % LANES >= HALF;
        end
      end
      in_col_addr[c] = bank_addr(in_step.group_row[in_col_group[c]], in_word);
    end
  end

  // ==========================================================================
  // W0: first-list samples of the same positions
  // ==========================================================================
  logic                   w0_valid;
  step_t                  w0_step;
  logic  [      1:0]      w0_word;
  logic  [LANES-1:0]      w0_lane;
  logic  [LANES-1:0]      w0_group;
  logic  [LANES-1:0][7:0] w0_pix;
  logic  [LANES-1:0][7:0] w0_first;
  wgt_t  [      1:0]      w0_wgt;

  always_ff @(posedge clk) begin
    if (!rst_n) w0_valid <= 1'b0;
    else w0_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      w0_step  <= in_step;
      w0_word  <= in_word;
      w0_lane  <= in_col_lane;
      w0_group <= in_col_group;
      w0_pix   <= in_col_pix;
    end
  end

  // Cr samples sit in the odd columns of an interleaved chroma row
  assign w0_wgt[0] = w0_step.wgt_a;
  assign w0_wgt[1] = w0_step.chroma ? w0_step.wgt_b : w0_step.wgt_a;

  // First-list samples are stored here, ahead of weighting, and wait for the
  // second list
  for (genvar c = 0; c < LANES; c++) begin : g_bank
    ids_ram_1r1w #(
        .WIDTH(8),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk    (clk),
        .wr_en  (w0_valid && w0_step.store_l0 && w0_lane[c]),
        .wr_addr(bank_addr(w0_step.group_row[w0_group[c]], w0_word)),
        .wr_data(w0_pix[c]),
        .rd_en  (in_valid && in_step.combine),
        .rd_addr(in_col_addr[c]),
        .rd_data(w0_first[c])
    );
  end

  // ==========================================================================
  // W1: one weighting lane a column
  // ==========================================================================
  logic                   w1_valid;
  // Steps travel whole; synthesis drops the fields no stage reads
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                  w1_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [      1:0]      w1_word;
  logic  [LANES-1:0]      w1_group;
  logic  [LANES-1:0]      w1_lane;
  logic  [LANES-1:0][7:0] result;

  always_ff @(posedge clk) begin
    if (!rst_n) w1_valid <= 1'b0;
    else w1_valid <= w0_valid;
  end

  always_ff @(posedge clk) begin
    if (w0_valid) begin
      w1_step  <= w0_step;
      w1_word  <= w0_word;
      w1_group <= w0_group;
    end
  end

  for (genvar c = 0; c < LANES; c++) begin : g_lane
    ids_mci_wp_lane u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (w0_valid && w0_lane[c]),
        .combine  (w0_step.combine),
        .wgt      (w0_wgt[c%2]),
        .first    (w0_first[c]),
        .pix      (w0_pix[c]),
        .out_valid(w1_lane[c]),
        .result   (result[c])
    );
  end

  // ==========================================================================
  // Rotation out of columns into row writes
  // ==========================================================================
  // Port p writes the row of parity p, so it takes byte b from the fixed
  // column (b + SKEW * p) mod LANES.
  logic [1:0] port_valid;
  logic [1:0] port_group;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      port_group[p] = w1_step.group_row[0][0] != 1'(p);
      port_valid[p] = w1_step.group_valid[port_group[p]] &&
          w1_step.group_row[port_group[p]][0] == 1'(p);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid   <= '0;
      done_valid <= 1'b0;
    end else begin
      wr_valid   <= (w1_valid && !w1_step.store_l0) ? port_valid : 2'b00;
      done_valid <= w1_valid && w1_step.mb_done;
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid) begin
      wr_slot   <= w1_step.slot;
      done_slot <= w1_step.slot;
      for (int p = 0; p < 2; p++) begin
        wr_row[p] <= w1_step.group_row[port_group[p]];
        for (int b = 0; b < 16; b++) begin
          wr_data[p][b] <= result[(b+SKEW*p)%LANES];
        end
        for (int w = 0; w < BUF_WORDS; w++) begin
          wr_mask[p][w] <= w1_lane[(4*w+SKEW*p)%LANES] &&
              w1_group[(4*w+SKEW*p)%LANES] == port_group[p] && (4 * w) / LANES == int'(w1_word);
        end
      end
    end
  end

endmodule
