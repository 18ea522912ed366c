// ============================================================================
// ids_cavlc_synout.sv : syntax record register towards ids_mbp
// ============================================================================

module ids_cavlc_synout
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoded macroblock
    input logic       push_mb,
    input mb_syntax_t rec,
    input logic       field,
    input logic       resid,
    input logic       pcm,
    input logic       hold,     // the record waits for its residual commit

    // Skipped macroblock
    input logic                 push_skip,
    input logic [MB_ADDR_W-1:0] skip_addr,
    input logic                 skip_field,
    input logic                 b_slice,

    // Tokens
    input logic                   push_start,
    input logic                   push_end,
    input err_vec_t               end_err,
    input logic     [MB_ADDR_W:0] end_next_mb,
    input logic                   push_pic_end,

    output logic                     free,        // a push is taken in this cycle
    output logic                     syn_valid,
    input  logic                     syn_ready,
    output syn_kind_e                syn_kind,
    output mb_syntax_t               syn_mb,
    output err_vec_t                 syn_err,
    output logic       [MB_ADDR_W:0] syn_next_mb
);

  logic full_q;

  assign syn_valid = full_q && !hold;
  assign free      = !full_q || (syn_valid && syn_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else begin
      if (syn_valid && syn_ready) full_q <= 1'b0;
      if (push_mb || push_skip || push_start || push_end || push_pic_end) full_q <= 1'b1;
    end
  end

  // The coded block flags of CAVLC macroblocks follow the coefficient counts,
  // 8x8 blocks set all four of their 4x4 entries
  always_ff @(posedge clk) begin
    if (push_mb) begin
      syn_kind     <= SYN_MB;
      syn_mb       <= rec;
      syn_mb.field <= field;
      syn_mb.resid <= resid;
      for (int b = 0; b < 16; b++) begin
        logic [1:0] q;
        q = 2'(b / 4);
        syn_mb.cbf_luma[b] <= pcm || (rec.transform_8x8 ?
            (rec.total_coeff_luma[4*q] != '0 || rec.total_coeff_luma[4*q+1] != '0 ||
             rec.total_coeff_luma[4*q+2] != '0 || rec.total_coeff_luma[4*q+3] != '0) :
            (rec.total_coeff_luma[b] != '0));
      end
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < 4; k++)
        syn_mb.cbf_chroma_ac[c][k] <= pcm || (rec.total_coeff_chroma[c][k] != '0);
      end
    end
    if (push_skip) begin
      syn_kind         <= SYN_MB;
      syn_mb           <= '0;
      syn_mb.mb_addr   <= skip_addr;
      syn_mb.field     <= skip_field;
      syn_mb.mb_class  <= b_slice ? MBC_B_SKIP : MBC_P_SKIP;
      syn_mb.part      <= PART_16X16;
      syn_mb.part_pred <= b_slice ? {4{2'(PRED_DIRECT)}} : {4{2'(PRED_L0)}};
    end
    if (push_start) syn_kind <= SYN_SLICE_START;
    if (push_end) begin
      syn_kind    <= SYN_SLICE_END;
      syn_err     <= end_err;
      syn_next_mb <= end_next_mb;
    end
    if (push_pic_end) syn_kind <= SYN_PIC_END;
  end

endmodule
