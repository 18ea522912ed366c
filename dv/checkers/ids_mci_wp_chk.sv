// ============================================================================
// ids_mci_wp_chk.sv : weighting lane columns and first-list banks
// ============================================================================

module ids_mci_wp_chk
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned LANES = mci_pixels(SMALL)
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             in_valid,
    input step_t                                            in_step,
    input logic  [LANES-1:0]                                in_lane,
    input logic  [LANES-1:0][                          7:0] in_pix,
    input logic  [LANES-1:0]                                col_lane,
    input logic  [LANES-1:0][                          7:0] col_pix,
    input logic  [LANES-1:0][$clog2(BUF_ROWS*16/LANES)-1:0] col_addr,
    input logic                                             w0_valid,
    input step_t                                            w0_step
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned SPLIT = (LANES == 16) ? 1 : 0;

  // ==========================================================================
  // Lane placement
  // ==========================================================================
  // The two lane halves of the large build cover adjacent rows, whose columns
  // are skewed against each other
  a_split_rows_adjacent :
  assert property (in_valid && in_step.group_valid == 2'b11 |->
      SPLIT == 1 && in_step.group_row[1] == in_step.group_row[0] + 1'b1);

  // Partition widths are whole 4-byte words, so lanes are valid by quads
  function automatic logic quads_whole(input logic [LANES-1:0] lane);
    logic whole;
    whole = 1'b1;
    for (int q = 0; q < LANES / 4; q++) begin
      if (lane[4*q+:4] != 4'b0000 && lane[4*q+:4] != 4'b1111) whole = 1'b0;
    end
    return whole;
  endfunction

  a_lane_quads :
  assert property (in_valid |-> quads_whole(in_lane));

  // Every valid lane lands in the column and bank address of its buffer row
  // and byte: column (byte + skew) mod LANES, skewed by half the lanes on odd
  // rows in the large build, and address row * 16 / LANES + byte / LANES
  function automatic logic placed(input step_t s, input logic [LANES-1:0] lane,
                                  input logic [LANES-1:0][7:0] pix, input logic [LANES-1:0] at_lane,
                                  input logic [LANES-1:0][7:0] at_pix,
                                  input logic [LANES-1:0][$clog2(BUF_ROWS*16/LANES)-1:0] at_addr);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      int unsigned group;
      int unsigned byte_index;
      int unsigned row;
      int unsigned col;
      int unsigned addr;
      group      = int'(lane_group(s.group_valid[1], LANES, i));
      byte_index = (int'(s.xbase) + int'(lane_col(s.group_valid[1], s.chunk, LANES, i))) % 16;
      row        = int'(s.group_row[group]);
      col        = (byte_index + SPLIT * (LANES / 2) * (row % 2)) % LANES;
      addr       = row * (16 / LANES) + byte_index / LANES;
      if (lane[i]) begin
        if (!at_lane[col] || at_pix[col] != pix[i] || int'(at_addr[col]) != addr) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_lane_column :
  assert property (in_valid |-> placed(in_step, in_lane, in_pix, col_lane, col_pix, col_addr));

  // ==========================================================================
  // First-list samples are stored before the second list reads them
  // ==========================================================================
  // Stores take place from W0, so a read in the same cycle would return the
  // old samples
  function automatic logic rows_meet(input step_t a, input step_t b);
    logic meet;
    meet = 1'b0;
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 2; k++) begin
        if (a.group_valid[i] && b.group_valid[k] && a.group_row[i] == b.group_row[k]) meet = 1'b1;
      end
    end
    return meet;
  endfunction

  a_first_list_ready :
  assert property (in_valid && in_step.combine |-> !(w0_valid && w0_step.store_l0 && rows_meet(
      in_step, w0_step
  )));

endmodule

bind ids_mci_wp ids_mci_wp_chk #(
    .SMALL(SMALL)
) u_ids_mci_wp_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_step (in_step),
    .in_lane (in_lane),
    .in_pix  (in_pix),
    .col_lane(in_col_lane),
    .col_pix (in_col_pix),
    .col_addr(in_col_addr),
    .w0_valid(w0_valid),
    .w0_step (w0_step)
);
