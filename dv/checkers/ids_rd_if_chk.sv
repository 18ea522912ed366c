// ============================================================================
// ids_rd_if_chk.sv : read client port contract
// ============================================================================

module ids_rd_if_chk
  import ids_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid,
    input logic              req_ready,
    input logic [ADDR_W-1:0] req_addr,
    input logic [       3:0] req_len,
    input logic [       4:0] req_tag,
    input logic              rsp_valid,
    input logic              rsp_last,
    input logic [       4:0] rsp_tag
);

  localparam int unsigned TAGS = 32;

  // ==========================================================================
  // Request handshake
  // ==========================================================================
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      {req_addr, req_len, req_tag}
  ));

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_valid));

  // ==========================================================================
  // Burst shape
  // ==========================================================================
  logic [ 4:0] beats;
  logic [12:0] end_offset;

  assign beats      = 5'(req_len) + 5'd1;
  assign end_offset = 13'(req_addr[11:0]) + 13'({beats, 4'b0});

  a_req_pow2 :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (beats & (beats - 5'd1)) == '0);

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req_addr[11:0] & (12'({beats, 4'b0}) - 12'd1)) == '0);

  a_req_4k :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> end_offset <= 13'h1000);

  // ==========================================================================
  // Responses against outstanding tags
  // ==========================================================================
  logic [TAGS-1:0]      outstanding;
  logic [TAGS-1:0][4:0] expected;
  logic [TAGS-1:0][4:0] received;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      expected    <= '0;
      received    <= '0;
    end else begin
      if (rsp_valid) begin
        received[rsp_tag] <= rsp_last ? '0 : received[rsp_tag] + 1'b1;
        if (rsp_last) outstanding[rsp_tag] <= 1'b0;
      end
      if (req_valid && req_ready) begin
        outstanding[req_tag] <= 1'b1;
        expected[req_tag]    <= beats;
        received[req_tag]    <= '0;
      end
    end
  end

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_ready |-> !outstanding[req_tag]);

  a_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding[rsp_tag]);

  a_rsp_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid |-> rsp_last == (received[rsp_tag] + 5'd1 == expected[rsp_tag]));

endmodule
