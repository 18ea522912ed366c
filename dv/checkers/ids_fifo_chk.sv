// ============================================================================
// ids_fifo_chk.sv : FIFO occupancy and order assertions
// ============================================================================

module ids_fifo_chk #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count
);

  // ==========================================================================
  // Shadow queue
  // ==========================================================================
  logic [DEPTH-1:0][WIDTH-1:0] shadow;
  logic [IDX_W-1:0]            head;
  logic [IDX_W-1:0]            tail;
  logic [  CNT_W:0]            held;
  logic                        push;
  logic                        pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      held <= '0;
    end else begin
      if (push) begin
        shadow[tail] <= in_data;
        tail         <= (tail == IDX_W'(DEPTH - 1)) ? '0 : tail + 1'b1;
      end
      if (pop) head <= (head == IDX_W'(DEPTH - 1)) ? '0 : head + 1'b1;
      held <= held + (CNT_W + 1)'(push) - (CNT_W + 1)'(pop);
    end
  end

  // ==========================================================================
  // Occupancy, order, nothing lost or duplicated
  // ==========================================================================
  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    held <= (CNT_W + 1)'(DEPTH) && (CNT_W + 1)'(count) == held);

  a_full_exact :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held != (CNT_W + 1)'(DEPTH)));

  a_empty_exact :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == shadow[head]);

endmodule
