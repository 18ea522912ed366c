// ============================================================================
// ids_mbp_out_chk.sv : slice markers on the ids_mci partition stream
// ============================================================================

module ids_mbp_out_chk
  import ids_pkg::*;
  import ids_mbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic res_valid,
    input logic res_ready,
    input res_t res,
    input logic marker_valid,
    input logic marker_bank,
    input logic marker_last,
    input logic marker_busy,

    input logic     part_valid,
    input logic     part_ready,
    input mv_part_t part
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  typedef struct packed {
    logic [31:0] results_before;
    logic        bank;
    logic        last;
  } mark_t;

  // ==========================================================================
  // Results taken, macroblock ends and markers on the stream
  // ==========================================================================
  logic         res_take;
  logic         out_marker;
  logic         out_mb_end;
  logic  [31:0] results_in;
  logic  [31:0] results_out;
  mark_t        marks       [$];
  mark_t        head;
  logic         head_valid;

  assign res_take   = res_valid && res_ready && res.inter;
  assign out_marker = part_valid && part_ready && part.pred == 2'b00 && !part.conceal;
  assign out_mb_end = part_valid && part_ready && !out_marker && part.mb_last;

  always_comb begin
    head_valid = marks.size() != 0;
    head       = '0;
    if (head_valid) head = marks[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      results_in  <= '0;
      results_out <= '0;
      marks.delete();
    end else begin
      results_in  <= results_in + 32'(res_take);
      results_out <= results_out + 32'(out_mb_end);
      if (out_marker && head_valid) void'(marks.pop_front());
      if (marker_valid)
        marks.push_back('{results_before: results_in, bank: marker_bank, last: marker_last});
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  logic parts_predict;

  always_comb begin
    parts_predict = 1'b1;
    for (int q = 0; q < 4; q++) begin
      if (!res.pred[0][q] && !res.pred[1][q] && !res.grey && res.info.mb_class != MBC_CONCEAL) begin
        parts_predict = 1'b0;
      end
    end
  end

  a_parts_predict :
  assert property (res_take |-> parts_predict);

  a_marker_drained :
  assert property (marker_valid |-> !marker_busy && !res_valid);

  a_marker_sent :
  assert property (out_marker |-> head_valid);

  a_results_sent :
  assert property (out_mb_end |-> results_out < results_in);

  // A marker follows every partition of the results taken before it, and
  // precedes every partition of those taken after it.
  a_marker_after :
  assert property (out_marker |-> results_out == head.results_before);

  a_marker_before :
  assert property (out_mb_end && head_valid |-> results_out < head.results_before);

  a_marker_fields :
  assert property (out_marker |-> part.bank == head.bank && part.pic_last == head.last && part.mb_last);

endmodule

bind ids_mbp_out ids_mbp_out_chk u_ids_mbp_out_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .res_valid   (res_valid),
    .res_ready   (res_ready),
    .res         (res),
    .marker_valid(marker_valid),
    .marker_bank (marker_bank),
    .marker_last (marker_last),
    .marker_busy (marker_busy),
    .part_valid  (mci_part.valid),
    .part_ready  (mci_part.ready),
    .part        (mci_part.part)
);
