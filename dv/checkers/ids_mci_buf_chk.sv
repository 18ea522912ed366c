// ============================================================================
// ids_mci_buf_chk.sv : prediction buffer row ports and slots
// ============================================================================

module ids_mci_buf_chk
  import ids_mci_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [1:0]                wr_valid,
    input logic                      wr_slot,
    input logic [1:0][BUF_ROW_W-1:0] wr_row,
    input logic [1:0][          1:0] state
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [1:0] SLOT_FILLING = 2'd1;

  // Each row port carries rows of its own parity, so the two row writes of a
  // cycle fall in different bank quarters
  a_write_parity_0 :
  assert property (wr_valid[0] |-> !wr_row[0][0]);

  a_write_parity_1 :
  assert property (wr_valid[1] |-> wr_row[1][0]);

  // Rows are written only into the slot being filled, so never into the one
  // whose blocks are read
  a_write_filling :
  assert property (wr_valid != 2'b00 |-> state[wr_slot] == SLOT_FILLING);

endmodule

bind ids_mci_buf ids_mci_buf_chk u_ids_mci_buf_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_slot (wr_slot),
    .wr_row  (wr_row),
    .state   (state)
);
