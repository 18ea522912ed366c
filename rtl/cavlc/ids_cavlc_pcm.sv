// ============================================================================
// ids_cavlc_pcm.sv : I_PCM samples into residual buffer chunks
// ============================================================================

module ids_cavlc_pcm
  import ids_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,     // a macroblock begins
    input  logic        take,      // four samples, window bits 63..32
    input  logic [31:0] samples,
    output logic        step_ok,   // a step may be taken
    output logic        finished,  // 384 samples read and written
    output logic        busy,      // a chunk waits for the buffer

    output logic                 wr_valid,
    input  logic                 wr_ready,
    output logic   [CHUNK_W-1:0] wr_chunk,
    output chunk_t               wr_data
);

  localparam int unsigned STEPS = 96;

  logic   [6:0] step_q;
  chunk_t       chunk_q;
  logic         wr_q;
  logic         chunk_end;

  assign chunk_end = (step_q[1:0] == 2'd3);
  assign step_ok   = (step_q != 7'(STEPS)) && (!chunk_end || !wr_q || wr_ready);
  assign finished  = (step_q == 7'(STEPS)) && !wr_q;
  assign busy      = wr_q;
  assign wr_valid  = wr_q;

  always_ff @(posedge clk) begin
    if (clear) step_q <= '0;
    else if (take) step_q <= step_q + 7'd1;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int k = 0; k < 4; k++) chunk_q[{step_q[1:0], 2'(k)}] <= LEVEL_W'(samples[31-8*k-:8]);
    end
  end

  // Luma rows go to chunks 0..15, chroma row pairs to 19..26
  always_ff @(posedge clk) begin
    if (!rst_n) wr_q <= 1'b0;
    else if (take && chunk_end) wr_q <= 1'b1;
    else if (wr_ready) wr_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (take && chunk_end) begin
      wr_chunk <= (step_q[6:2] < 5'd16) ? CHUNK_W'(step_q[6:2]) : CHUNK_W'(step_q[6:2]) + CHUNK_W'(3);
      wr_data <= chunk_q;
      for (int k = 0; k < 4; k++) wr_data[{2'd3, 2'(k)}] <= LEVEL_W'(samples[31-8*k-:8]);
    end
  end

endmodule
