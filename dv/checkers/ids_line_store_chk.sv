// ============================================================================
// ids_line_store_chk.sv : line store access and spill order assertions
// ============================================================================

module ids_line_store_chk
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
    input logic            pic_start,
    input logic [MB_X_W:0] width,
    input logic            wr_en,
    input logic [MB_X_W:0] wr_col,
    input logic            wr_ready,
    input logic            rd_en,
    input logic            rd_ready,
    input logic            put_valid,
    input logic [     4:0] put_recs
);

  localparam int unsigned COLS = line_store_mbs(SMALL);

  logic            spill_on;
  logic [MB_X_W:0] expect_col;

  assign spill_on = SMALL && (width > (MB_X_W + 1)'(COLS));

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) expect_col <= '0;
    else if (wr_en) expect_col <= (expect_col + 1'b1 == width) ? '0 : expect_col + 1'b1;
  end

  // ==========================================================================
  // Unit side
  // ==========================================================================
  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_ready);

  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_ready);

  // The window and the spill region hold records in write order.
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || pic_start)
      wr_en && spill_on |-> wr_col == expect_col);

  // ==========================================================================
  // Spill side
  // ==========================================================================
  a_put_whole_records :
  assert property (@(posedge clk) disable iff (!rst_n) put_valid |-> put_recs != '0);

  a_no_spill_narrow :
  assert property (@(posedge clk) disable iff (!rst_n || pic_start) !spill_on |-> !put_valid);

endmodule
