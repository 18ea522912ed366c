// ============================================================================
// ids_wr_if_chk.sv : write client port contract
// ============================================================================

module ids_wr_if_chk
  import ids_pkg::*;
#(
    parameter bit TAGGED = 1'b1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic [    ADDR_W-1:0] req_addr,
    input logic [           3:0] req_len,
    input logic [           4:0] req_tag,
    input logic                  dat_valid,
    input logic                  dat_ready,
    input logic [AXI_DATA_W-1:0] dat_data,
    input logic [AXI_STRB_W-1:0] dat_strb,
    input logic                  dat_last,
    input logic                  rsp_valid,
    input logic [           4:0] rsp_tag
);

  localparam int unsigned TAGS = 32;
  localparam int unsigned DEPTH = 8;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      {req_addr, req_len, req_tag}
  ));

  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_valid && !dat_ready |=> dat_valid && $stable(
      {dat_data, dat_strb, dat_last}
  ));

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
  // Data beats follow requests in order
  // ==========================================================================
  // Lengths of accepted requests wait in a small ring until their data
  // beats have passed; dat_last must mark the final beat of each.
  logic [DEPTH-1:0][4:0] lens;
  logic [      2:0]      wr_ptr;
  logic [      2:0]      rd_ptr;
  logic [      3:0]      queued;
  logic [      4:0]      beat;
  logic                  req_fire;
  logic                  dat_fire;

  assign req_fire = req_valid && req_ready;
  assign dat_fire = dat_valid && dat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      queued <= '0;
      beat   <= '0;
    end else begin
      if (req_fire) begin
        lens[wr_ptr] <= beats;
        wr_ptr       <= wr_ptr + 1'b1;
      end
      if (dat_fire) begin
        beat <= dat_last ? '0 : beat + 1'b1;
        if (dat_last) rd_ptr <= rd_ptr + 1'b1;
      end
      queued <= queued + 4'(req_fire) - 4'(dat_fire && dat_last);
    end
  end

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= 4'(DEPTH));

  a_dat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_fire && (queued != '0) |-> dat_last == (beat + 5'd1 == lens[rd_ptr]));

  // ==========================================================================
  // Responses
  // ==========================================================================
  logic [TAGS-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (rsp_valid) outstanding[rsp_tag] <= 1'b0;
      if (req_fire) outstanding[req_tag] <= 1'b1;
    end
  end

  if (TAGGED) begin : g_tagged
    a_tag_unique :
    assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !outstanding[req_tag]);

    a_rsp_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding[rsp_tag]);
  end

endmodule
