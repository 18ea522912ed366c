// ============================================================================
// ids_mbp_intra.sv : Intra4x4 and Intra8x8 prediction mode derivation
// ============================================================================

module ids_mbp_intra
  import ids_pkg::*;
  import ids_mbp_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic             transform_8x8,
    input  logic [15:0]      prev_flag,
    input  logic [15:0][2:0] rem_mode,
    // Only some fields of the shared record are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  nbr_t             nbr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             busy,
    output logic [15:0][3:0] mode
);

  localparam logic [3:0] MODE_DC = 4'd2;

  // One block a cycle in decoding order. An 8x8 block takes the neighbours
  // of its top-left 4x4 block and fills all four entries.
  logic [3:0] blk;
  logic [1:0] bx;
  logic [1:0] by;
  logic       a_dc;
  logic       b_dc;
  logic [3:0] a_mode;
  logic [3:0] b_mode;
  logic [3:0] pred;
  logic [3:0] result;

  assign bx = {blk[2], blk[0]};
  assign by = {blk[3], blk[1]};

  always_comb begin
    if (bx == 2'd0) begin
      a_dc   = nbr.a_dc[by];
      a_mode = nbr.a_mode[by];
    end else begin
      a_dc   = 1'b0;
      a_mode = mode[blk_idx(bx-1'b1, by)];
    end
    if (by == 2'd0) begin
      b_dc   = nbr.b_dc;
      b_mode = nbr.b_mode[bx];
    end else begin
      b_dc   = 1'b0;
      b_mode = mode[blk_idx(bx, by-1'b1)];
    end
    if (a_dc || b_dc) pred = MODE_DC;
    else pred = (a_mode < b_mode) ? a_mode : b_mode;
    if (prev_flag[blk]) result = pred;
    else if ({1'b0, rem_mode[blk]} < pred) result = {1'b0, rem_mode[blk]};
    else result = {1'b0, rem_mode[blk]} + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      blk  <= '0;
      mode <= '0;
    end else if (start) begin
      busy <= 1'b1;
      blk  <= '0;
      mode <= {16{MODE_DC}};
    end else if (busy) begin
      if (transform_8x8) begin
        mode[blk+:4] <= {4{result}};
        blk          <= blk + 3'd4;
        if (blk == 4'd12) busy <= 1'b0;
      end else begin
        mode[blk] <= result;
        blk       <= blk + 1'b1;
        if (blk == 4'd15) busy <= 1'b0;
      end
    end
  end

endmodule
