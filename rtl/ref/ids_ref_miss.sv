// ============================================================================
// ids_ref_miss.sv : miss entries, fill requests and fill responses
// ============================================================================

module ids_ref_miss
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL   = 1'b0,
    parameter  int unsigned LOC_W   = 6,
    localparam int unsigned ENTRIES = max_reads(SMALL),
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned RAM_A_W = 1 + LOC_W
) (
    input logic clk,
    input logic rst_n,

    // Allocation from the tag stage
    output logic                           miss_free,
    input  logic                           alloc_valid,
    input  logic [ADDR_W-1:0]              alloc_addr,
    input  logic                           alloc_pair,
    input  logic [       1:0][TBANK_W-1:0] alloc_tbank,
    input  logic [       1:0][  LOC_W-1:0] alloc_loc,

    // Memory read port
    ids_rd_if.client rd,

    // Data RAM writes and line completion
    output logic                  fill_valid,
    output logic [           1:0] fill_row_bank,
    output logic [           1:0] fill_word,
    output logic [   RAM_A_W-1:0] fill_addr,
    output logic [AXI_DATA_W-1:0] fill_data,
    output logic                  present_set,
    output logic [   TBANK_W-1:0] present_tbank,
    output logic [     LOC_W-1:0] present_loc,
    output logic                  fill_err,
    output logic                  idle
);

  localparam int unsigned REQ_W = ADDR_W + 4 + ENTRY_W;

  // ==========================================================================
  // Entry table
  // ==========================================================================
  logic [ENTRIES-1:0]                   free;
  logic [ENTRIES-1:0][1:0][TBANK_W-1:0] entry_tbank;
  logic [ENTRIES-1:0][1:0][  LOC_W-1:0] entry_loc;
  logic [ENTRIES-1:0][2:0]              entry_beat;
  logic [ENTRY_W-1:0]                   pick;

  always_comb begin
    pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (free[e]) pick = ENTRY_W'(e);
    end
  end

  // ==========================================================================
  // Request queue, never full: it holds at most one request per entry
  // ==========================================================================
  logic                           req_in_ready;
  logic [              REQ_W-1:0] req_out;
  logic [$clog2(ENTRIES + 1)-1:0] req_count;

  ids_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(ENTRIES)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_valid),
      .in_ready (req_in_ready),
      .in_data  ({alloc_addr, alloc_pair ? 4'd7 : 4'd3, pick}),
      .out_valid(rd.req_valid),
      .out_ready(rd.req_ready),
      .out_data (req_out),
      .count    (req_count)
  );

  assign miss_free   = free != '0 && req_in_ready;
  assign rd.req_addr = req_out[REQ_W-1-:ADDR_W];
  assign rd.req_len  = req_out[ENTRY_W+:4];
  assign rd.req_tag  = 5'(req_out[ENTRY_W-1:0]);

  // ==========================================================================
  // Responses
  // ==========================================================================
  logic                  r1_valid;
  logic [   ENTRY_W-1:0] r1_tag;
  logic [AXI_DATA_W-1:0] r1_data;
  logic                  r1_last;
  logic                  r1_err;
  logic [           2:0] r1_beat;
  logic                  r1_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_err   <= 1'b0;
    end else begin
      r1_valid <= rd.rsp_valid;
      r1_err   <= rd.rsp_valid && rd.rsp_err;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.rsp_valid) begin
      r1_tag  <= ENTRY_W'(rd.rsp_tag);
      r1_data <= rd.rsp_data;
      r1_last <= rd.rsp_last;
    end
  end

  assign r1_beat       = entry_beat[r1_tag];
  assign r1_line       = r1_beat[2];

  assign fill_valid    = r1_valid;
  assign fill_row_bank = entry_tbank[r1_tag][r1_line][2:1];
  assign fill_word     = r1_beat[1:0];
  assign fill_addr     = {entry_tbank[r1_tag][r1_line][0], entry_loc[r1_tag][r1_line]};
  assign fill_data     = r1_data;
  assign present_set   = r1_valid && r1_beat[1:0] == 2'd3;
  assign present_tbank = entry_tbank[r1_tag][r1_line];
  assign present_loc   = entry_loc[r1_tag][r1_line];
  assign fill_err      = r1_err;

  // ==========================================================================
  // Entry state
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free       <= '1;
      entry_beat <= '0;
    end else begin
      if (r1_valid) begin
        entry_beat[r1_tag] <= r1_last ? 3'd0 : r1_beat + 3'd1;
        if (r1_last) free[r1_tag] <= 1'b1;
      end
      if (alloc_valid) free[pick] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      entry_tbank[pick] <= alloc_tbank;
      entry_loc[pick]   <= alloc_loc;
    end
  end

  assign idle = free == '1 && req_count == '0;

endmodule
