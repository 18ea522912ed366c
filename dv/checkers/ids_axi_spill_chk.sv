// ============================================================================
// ids_axi_spill_chk.sv : row spill engine ordering assertions
// ============================================================================

module ids_axi_spill_chk
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       pic_start,
    input logic                                                       spill_on,
    input logic [        MB_X_W:0]                                    width,
    input logic [SPILL_STORES-1:0][                      MB_ADDR_W:0] wr_lin,
    input logic [SPILL_STORES-1:0][                      MB_ADDR_W:0] acked,
    input logic [SPILL_STORES-1:0][                      MB_ADDR_W:0] rd_lin,
    input logic [SPILL_STORES-1:0][                      MB_ADDR_W:0] filled,
    input logic [SPILL_STORES-1:0][$clog2(line_store_mbs(SMALL)+1):0] credit,
    input logic                                                       rd_req_valid,
    input logic                                                       rd_req_ready,
    input logic [      ADDR_W-1:0]                                    rd_req_addr,
    input logic [             3:0]                                    rd_req_len,
    input logic [             4:0]                                    rd_req_tag,
    input logic                                                       wr_req_valid,
    input logic                                                       wr_req_ready,
    input logic [      ADDR_W-1:0]                                    wr_req_addr,
    input logic [             3:0]                                    wr_req_len,
    input logic [             4:0]                                    wr_req_tag
);

  localparam int unsigned WIN = line_store_mbs(SMALL);

  // ==========================================================================
  // Request ports
  // ==========================================================================
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || pic_start)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_len
  ) && $stable(
      rd_req_tag
  ));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || pic_start)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req_addr
  ) && $stable(
      wr_req_len
  ) && $stable(
      wr_req_tag
  ));

  // Bursts of 1 to 16 beats, aligned to their size
  a_rd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_addr & ((ADDR_W'(rd_req_len) + 1'b1) * 16 - 1'b1)) == '0);

  a_wr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> (wr_req_addr & ((ADDR_W'(wr_req_len) + 1'b1) * 16 - 1'b1)) == '0);

  a_no_spill_narrow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !spill_on |-> !rd_req_valid && !wr_req_valid);

  // ==========================================================================
  // Ordering per store
  // ==========================================================================
  for (genvar s = 0; s < SPILL_STORES; s++) begin : g_store
    // A record is read only after its write's B response.
    a_read_after_b :
    assert property (@(posedge clk) disable iff (!rst_n) rd_lin[s] <= acked[s]);

    a_acked_written :
    assert property (@(posedge clk) disable iff (!rst_n) acked[s] <= wr_lin[s]);

    // A column is written again only after its previous record came back.
    a_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        spill_on |-> wr_lin[s] <= filled[s] + (MB_ADDR_W + 1)'(width));

    a_filled_requested :
    assert property (@(posedge clk) disable iff (!rst_n) filled[s] <= rd_lin[s]);

    // Reads only into released window slots
    a_credit_window :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(credit[s]) <= WIN);
  end

endmodule
