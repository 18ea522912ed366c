// ============================================================================
// ids_cabac_engine_chk.sv : arithmetic decoder invariants
// ============================================================================

module ids_cabac_engine_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       init_done,
    input logic       rsp_valid,
    input logic       rsp_terminated,
    input logic [8:0] range_q,
    input logic [8:0] offset_q
);

  logic armed;

  // Range and offset are defined from the first initialization on
  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b0;
    else if (init_done) armed <= 1'b1;
  end

  // Range and offset after every renormalization. A terminate bin of 1 ends
  // the code without one, so that step is left out.
  a_range_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   armed && rsp_valid && !rsp_terminated |-> range_q >= 9'd256 && range_q <= 9'd510);

  a_offset_below_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   armed && rsp_valid && !rsp_terminated |-> offset_q < range_q);

endmodule

bind ids_cabac_engine ids_cabac_engine_chk u_ids_cabac_engine_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .rsp_valid     (rsp_valid),
    .rsp_terminated(rsp_terminated),
    .range_q       (range_q),
    .offset_q      (offset_q)
);
