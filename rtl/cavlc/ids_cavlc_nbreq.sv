// ============================================================================
// ids_cavlc_nbreq.sv : neighbour context request and response capture
// ============================================================================

module ids_cavlc_nbreq
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    go,
    input  logic    [MB_ADDR_W-1:0] go_mb_addr,
    input  logic                    go_field,
    input  logic                    clear,
    output logic                    free,        // no request outstanding
    output logic                    ok,          // context of the last request held
    output nb_use_t                 ctx,

    output logic                    req_valid,
    input  logic                    req_ready,
    output logic    [MB_ADDR_W-1:0] req_mb_addr,
    output logic                    req_field,
    input  logic                    rsp_valid,
    // CAVLC reads the pair flags and the coefficient counts of the edges only
    /* verilator lint_off UNUSEDSIGNAL */
    input  nb_ctx_t                 rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic pend_q;  // request not yet accepted
  logic wait_q;  // response not yet seen
  logic fire;

  assign fire      = req_valid && req_ready;
  assign req_valid = pend_q;
  assign free      = !pend_q && !wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      wait_q <= 1'b0;
      ok     <= 1'b0;
    end else begin
      if (go) begin
        pend_q <= 1'b1;
        ok     <= 1'b0;
      end else if (fire) begin
        pend_q <= 1'b0;
      end
      if (fire) wait_q <= 1'b1;
      if (rsp_valid && (wait_q || fire)) begin
        wait_q <= 1'b0;
        ok     <= 1'b1;
      end
      if (clear) ok <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      req_mb_addr <= go_mb_addr;
      req_field   <= go_field;
    end
    if (rsp_valid) begin
      ctx.pair_a_avail          <= rsp.pair_a_avail;
      ctx.pair_a_field          <= rsp.pair_a_field;
      ctx.pair_b_avail          <= rsp.pair_b_avail;
      ctx.pair_b_field          <= rsp.pair_b_field;
      ctx.counts.a_avail        <= rsp.edge_a.avail;
      ctx.counts.a_luma         <= rsp.edge_a.total_coeff_luma;
      ctx.counts.a_chroma_avail <= rsp.edge_a.chroma_avail;
      ctx.counts.a_chroma       <= rsp.edge_a.total_coeff_chroma;
      ctx.counts.b_avail        <= rsp.edge_b.avail;
      ctx.counts.b_luma         <= rsp.edge_b.total_coeff_luma;
      ctx.counts.b_chroma_avail <= rsp.edge_b.chroma_avail;
      ctx.counts.b_chroma       <= rsp.edge_b.total_coeff_chroma;
    end
  end

endmodule
