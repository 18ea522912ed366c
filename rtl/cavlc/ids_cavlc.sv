// ============================================================================
// ids_cavlc.sv : CAVLC entropy decoder, macroblock layer and residuals
// ============================================================================

module ids_cavlc
  import ids_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           ids_pic_if.user  pic,
           ids_bits_if.ent  bits,
           ids_mbsyn_if.src syn,
           ids_nbctx_if.ent nb,
           ids_coef_if.ent  coef,
    output err_vec_t        err
);

  localparam int unsigned MAX_ADVANCE = 32;

  // ==========================================================================
  // Bit window. Elements of more than 32 bits advance over two cycles.
  // ==========================================================================
  logic       win_ok;
  logic       take;
  logic [6:0] take_len;
  logic       mb_take;
  logic [6:0] mb_take_len;
  logic       rs_take;
  logic [6:0] rs_take_len;
  logic       rest_q;
  logic [5:0] rest_len_q;

  assign win_ok   = bits.valid && !rest_q;
  assign take     = mb_take || rs_take;
  assign take_len = mb_take ? mb_take_len : rs_take_len;

  always_comb begin
    bits.advance     = 1'b0;
    bits.advance_len = '0;
    if (rest_q) begin
      bits.advance     = bits.valid;
      bits.advance_len = rest_len_q;
    end else if (win_ok && take && take_len != '0) begin
      bits.advance     = 1'b1;
      bits.advance_len = (take_len > 7'(MAX_ADVANCE)) ? 6'(MAX_ADVANCE) : take_len[5:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rest_q <= 1'b0;
    end else if (rest_q) begin
      if (bits.valid) rest_q <= 1'b0;
    end else if (win_ok && take && take_len > 7'(MAX_ADVANCE)) begin
      rest_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (win_ok && take) rest_len_q <= 6'(take_len - 7'(MAX_ADVANCE));
  end

  // ==========================================================================
  // Macroblock layer and residual blocks
  // ==========================================================================
  logic                      rs_start;
  logic signed [        5:0] rs_nc;
  logic        [        4:0] rs_max;
  logic                      rs_ac;
  logic        [CHUNK_W-1:0] rs_chunk;
  logic                      rs_abort;
  logic                      rs_accept;
  logic        [        4:0] rs_tc;
  logic                      rs_fail;
  err_vec_t                  rs_fail_err;
  logic                      rs_range;
  logic                      rs_parsed;
  logic                      rs_idle;
  logic                      rs_wr_valid;
  logic        [CHUNK_W-1:0] rs_wr_chunk;
  chunk_t                    rs_wr_data;
  logic                      pcm_wr_valid;
  logic        [CHUNK_W-1:0] pcm_wr_chunk;
  chunk_t                    pcm_wr_data;

  ids_cavlc_mb u_mb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pic_start           (pic.start),
      .width_mbs           (pic.params.width_mbs),
      .height_mbs          (pic.params.height_mbs),
      .transform_8x8_mode  (pic.params.transform_8x8_mode),
      .direct_8x8_inference(pic.params.direct_8x8_inference),
      .slice_start         (bits.start),
      .slice_hdr           (bits.hdr),
      .pic_end             (bits.pic_end),
      .slice_done          (bits.done),
      .slice_err           (bits.done_err),
      .win                 (bits.window),
      .avail               (bits.avail),
      .byte_phase          (bits.byte_phase),
      .win_ok              (win_ok),
      .take                (mb_take),
      .take_len            (mb_take_len),
      .rs_start            (rs_start),
      .rs_nc               (rs_nc),
      .rs_max              (rs_max),
      .rs_ac               (rs_ac),
      .rs_chunk            (rs_chunk),
      .rs_abort            (rs_abort),
      .rs_accept           (rs_accept),
      .rs_tc               (rs_tc),
      .rs_fail             (rs_fail),
      .rs_fail_err         (rs_fail_err),
      .rs_range            (rs_range),
      .rs_idle             (rs_idle),
      .rs_parsed           (rs_parsed),
      .pcm_wr_valid        (pcm_wr_valid),
      .pcm_wr_ready        (coef.wr_ready),
      .pcm_wr_chunk        (pcm_wr_chunk),
      .pcm_wr_data         (pcm_wr_data),
      .commit              (coef.commit),
      .commit_mask         (coef.commit_mask),
      .commit_pcm          (coef.commit_pcm),
      .discard             (coef.discard),
      .syn_valid           (syn.valid),
      .syn_ready           (syn.ready),
      .syn_kind            (syn.kind),
      .syn_mb              (syn.mb),
      .syn_err             (syn.err),
      .syn_next_mb         (syn.next_mb),
      .nb_req_valid        (nb.req_valid),
      .nb_req_ready        (nb.req_ready),
      .nb_req_mb_addr      (nb.req_mb_addr),
      .nb_req_field        (nb.req_field),
      .nb_rsp_valid        (nb.rsp_valid),
      .nb_rsp              (nb.rsp),
      .err                 (err)
  );

  assign syn.hdr = bits.hdr;

  ids_cavlc_resid u_resid (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (rs_start),
      .nc         (rs_nc),
      .max_coeff  (rs_max),
      .ac         (rs_ac),
      .chunk      (rs_chunk),
      .abort      (rs_abort),
      .accept     (rs_accept),
      .total_coeff(rs_tc),
      .fail       (rs_fail),
      .fail_err   (rs_fail_err),
      .range      (rs_range),
      .parsed     (rs_parsed),
      .idle       (rs_idle),
      .win        (bits.window),
      .avail      (bits.avail),
      .win_ok     (win_ok),
      .take       (rs_take),
      .take_len   (rs_take_len),
      .wr_valid   (rs_wr_valid),
      .wr_ready   (coef.wr_ready),
      .wr_chunk   (rs_wr_chunk),
      .wr_data    (rs_wr_data)
  );

  // ==========================================================================
  // Residual buffer writes, residual chunks or I_PCM samples
  // ==========================================================================
  assign coef.wr_valid = rs_wr_valid || pcm_wr_valid;
  assign coef.wr_chunk = pcm_wr_valid ? pcm_wr_chunk : rs_wr_chunk;
  assign coef.wr_data  = pcm_wr_valid ? pcm_wr_data : rs_wr_data;

endmodule
