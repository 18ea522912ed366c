// ============================================================================
// ids_ref_queue_formal.sv : ids_ref_queue proof harness with one tracked token
// ============================================================================

module ids_ref_queue_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk,
    input logic             reset_request,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  logic             rst_n;
  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic             empty;

  ids_ref_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .empty    (empty)
  );

  // Reset in the first cycle and at any later time
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // Shadow occupancy
  logic       push;
  logic       pop;
  logic [7:0] held;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + 8'(push) - 8'(pop);
  end

  // Tracked token: an arbitrary value, pushed once at an arbitrary time.
  // The register is never written, so the solver picks its value once.
  logic [WIDTH-1:0] token;

  always_ff @(posedge clk) token <= token;
  logic       tracking;
  logic       delivered;
  logic [7:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking  <= 1'b0;
      delivered <= 1'b0;
      ahead     <= '0;
    end else if (!tracking && !delivered && pick && push && (in_data == token)) begin
      tracking <= 1'b1;
      ahead    <= held - 8'(pop);
    end else if (tracking && pop) begin
      if (ahead == '0) begin
        tracking  <= 1'b0;
        delivered <= 1'b1;
      end
      ahead <= ahead - 1'b1;
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_held_bound : assert (held <= 8'(DEPTH + 2));
      p_room : assert (in_ready || held >= 8'(DEPTH));
      p_empty_exact : assert (empty == (held == '0));
      p_no_phantom : assert (!out_valid || held != '0);
      p_token_kept : assert (!tracking || ahead < held);
      p_token_order : assert (!(tracking && pop && ahead == '0) || out_data == token);
    end
  end

endmodule
