// ============================================================================
// ids_ref_queue.sv : RAM-backed FIFO with a two-entry output stage
// ============================================================================

module ids_ref_queue #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 3)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic             empty
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] ram_count;
  logic             push;
  logic             ram_read;
  logic             read_pending;
  logic [WIDTH-1:0] ram_data;
  logic [      1:0] out_count;

  // Room is reserved before each read, so the output stage always accepts
  /* verilator lint_off UNUSEDSIGNAL */
  logic             out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The RAM read takes a cycle, so a read is started only when the output
  // stage has room for it beside any read still in flight.
  assign push     = in_valid && in_ready;
  assign in_ready = ram_count != CNT_W'(DEPTH);
  assign ram_read = ram_count != '0 && (32'(out_count) + 32'(read_pending) < 2);
  assign empty    = ram_count == '0 && !read_pending && out_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (ram_read) rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      ram_count    <= ram_count + CNT_W'(push) - CNT_W'(ram_read);
      read_pending <= ram_read;
    end
  end

  ids_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_data)
  );

  ids_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_in_ready),
      .in_data  (ram_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

endmodule
