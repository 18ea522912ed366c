// ============================================================================
// ids_ref_miss_chk.sv : miss entry ownership and fill placement assertions
// ============================================================================

module ids_ref_miss_chk
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL   = 1'b0,
    parameter  int unsigned LOC_W   = 6,
    localparam int unsigned ENTRIES = max_reads(SMALL),
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned RAM_A_W = 1 + LOC_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            miss_free,
    input logic                            alloc_valid,
    input logic                            alloc_pair,
    input logic [        1:0][TBANK_W-1:0] alloc_tbank,
    input logic [        1:0][  LOC_W-1:0] alloc_loc,
    input logic                            req_valid,
    input logic                            req_ready,
    input logic [        3:0]              req_len,
    input logic [        4:0]              req_tag,
    input logic                            rsp_valid,
    input logic                            rsp_last,
    input logic [        4:0]              rsp_tag,
    input logic                            fill_valid,
    input logic [        1:0]              fill_row_bank,
    input logic [        1:0]              fill_word,
    input logic [RAM_A_W-1:0]              fill_addr,
    input logic                            present_set,
    input logic [TBANK_W-1:0]              present_tbank,
    input logic [  LOC_W-1:0]              present_loc
);

  localparam int unsigned LINE_W = 1 + 2 * (TBANK_W + LOC_W);

  // ==========================================================================
  // Allocations in request order
  // ==========================================================================
  logic [ENTRIES-1:0][LINE_W-1:0] queue;
  logic [ENTRY_W-1:0]             queue_wr;
  logic [ENTRY_W-1:0]             queue_rd;
  logic                           req_fire;

  assign req_fire = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr <= '0;
      queue_rd <= '0;
    end else begin
      if (alloc_valid) begin
        queue[queue_wr] <= {alloc_pair, alloc_tbank, alloc_loc};
        queue_wr        <= queue_wr + 1'b1;
      end
      if (req_fire) queue_rd <= queue_rd + 1'b1;
    end
  end

  // ==========================================================================
  // Lines per open entry
  // ==========================================================================
  logic [ENTRIES-1:0]                   open;
  logic [ENTRIES-1:0]                   entry_pair;
  logic [ENTRIES-1:0][1:0][TBANK_W-1:0] entry_tbank;
  logic [ENTRIES-1:0][1:0][  LOC_W-1:0] entry_loc;
  logic [ENTRIES-1:0][3:0]              entry_beat;
  logic [ENTRIES-1:0][1:0]              entry_present;

  logic                                 beat_seen;
  logic [ENTRY_W-1:0]                   beat_entry;
  logic [        3:0]                   beat_index;
  logic                                 beat_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open      <= '0;
      beat_seen <= 1'b0;
    end else begin
      beat_seen <= rsp_valid;
      if (rsp_valid) begin
        beat_entry                    <= ENTRY_W'(rsp_tag);
        beat_index                    <= entry_beat[ENTRY_W'(rsp_tag)];
        entry_beat[ENTRY_W'(rsp_tag)] <= entry_beat[ENTRY_W'(rsp_tag)] + 4'd1;
        if (rsp_last) open[ENTRY_W'(rsp_tag)] <= 1'b0;
      end
      if (beat_seen && present_set) entry_present[beat_entry] <= entry_present[beat_entry] + 2'd1;
      if (req_fire) begin
        {entry_pair[ENTRY_W'(req_tag)], entry_tbank[ENTRY_W'(req_tag)],
         entry_loc[ENTRY_W'(req_tag)]}   <= queue[queue_rd];
        open[ENTRY_W'(req_tag)] <= 1'b1;
        entry_beat[ENTRY_W'(req_tag)] <= '0;
        entry_present[ENTRY_W'(req_tag)] <= '0;
      end
    end
  end

  assign beat_line = beat_index[2];

  // ==========================================================================
  // Ownership
  // ==========================================================================
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> miss_free);

  a_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> {1'b0, req_tag} < 6'(ENTRIES) && !open[ENTRY_W'(req_tag)]);

  a_request_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> req_len == (queue[queue_rd][LINE_W-1] ? 4'd7 : 4'd3));

  // ==========================================================================
  // Fill placement, each line made present once
  // ==========================================================================
  a_fill_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_seen |-> fill_valid && fill_word == beat_index[1:0] &&
      present_set == (beat_index[1:0] == 2'd3) &&
      fill_addr == {entry_tbank[beat_entry][beat_line][0], entry_loc[beat_entry][beat_line]} &&
      fill_row_bank == entry_tbank[beat_entry][beat_line][2:1]);

  a_present_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_seen && present_set |-> present_tbank == entry_tbank[beat_entry][beat_line] &&
      present_loc == entry_loc[beat_entry][beat_line]);

  a_filled_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_seen && present_set |-> entry_present[beat_entry] < (entry_pair[beat_entry] ? 2'd2 : 2'd1));

endmodule

bind ids_ref_miss ids_ref_miss_chk #(
    .SMALL(SMALL),
    .LOC_W(LOC_W)
) u_ref_miss_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .miss_free    (miss_free),
    .alloc_valid  (alloc_valid),
    .alloc_pair   (alloc_pair),
    .alloc_tbank  (alloc_tbank),
    .alloc_loc    (alloc_loc),
    .req_valid    (rd.req_valid),
    .req_ready    (rd.req_ready),
    .req_len      (rd.req_len),
    .req_tag      (rd.req_tag),
    .rsp_valid    (rd.rsp_valid),
    .rsp_last     (rd.rsp_last),
    .rsp_tag      (rd.rsp_tag),
    .fill_valid   (fill_valid),
    .fill_row_bank(fill_row_bank),
    .fill_word    (fill_word),
    .fill_addr    (fill_addr),
    .present_set  (present_set),
    .present_tbank(present_tbank),
    .present_loc  (present_loc)
);
