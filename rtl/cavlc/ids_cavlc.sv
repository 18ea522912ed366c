// ============================================================================
// ids_cavlc.sv : CAVLC entropy decoder, slice data to residual chunks
// ============================================================================

module ids_cavlc
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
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

  // ==========================================================================
  // Bit window
  // ==========================================================================
  // The parser whose state reads the window claims it, and the window moves
  // by the element's length whether or not the element is legal. A failed
  // element closes the slice, so nothing reads the window after it, and the
  // length needs no validity checks ahead of the window shift.
  logic       win_ok;
  logic       sl_want;
  logic [5:0] sl_len;
  logic       mb_want;
  logic [5:0] mb_len;
  logic       rs_want;
  logic [5:0] rs_len;

  assign win_ok           = bits.valid;
  assign bits.advance     = win_ok && (sl_want || mb_want || rs_want);
  assign bits.advance_len = sl_want ? sl_len : mb_want ? mb_len : rs_len;

  // ==========================================================================
  // Slice data loop, macroblock layer and residual blocks
  // ==========================================================================
  ue_t                         ue;
  logic        [          5:0] ue_len;
  slice_type_e                 slice_type;
  logic        [          4:0] num_ref_l0;
  logic        [          4:0] num_ref_l1;
  logic                        mb_go;
  logic        [MB_ADDR_W-1:0] mb_addr;
  logic                        mb_field;
  logic                        mb_retire;
  logic                        mb_done;
  logic                        mb_fail;
  err_vec_t                    mb_fail_err;
  logic                        mb_slot_busy;
  logic                        slice_fail;
  mb_syntax_t                  mb_rec;
  logic                        mb_rec_field;
  logic                        mb_resid;
  logic                        mb_pcm;
  logic                        mb_hold;

  logic                        rs_start;
  logic signed [          5:0] rs_nc;
  logic        [          4:0] rs_max;
  logic                        rs_ac;
  logic        [  CHUNK_W-1:0] rs_chunk;
  logic                        rs_abort;
  logic                        rs_accept;
  logic        [          4:0] rs_tc;
  logic                        rs_fail;
  err_vec_t                    rs_fail_err;
  logic                        rs_range;
  logic                        rs_parsed;
  logic                        rs_idle;
  logic                        rs_wr_valid;
  logic        [  CHUNK_W-1:0] rs_wr_chunk;
  chunk_t                      rs_wr_data;
  logic                        pcm_wr_valid;
  logic        [  CHUNK_W-1:0] pcm_wr_chunk;
  chunk_t                      pcm_wr_data;

  logic                        nb_go;
  logic        [MB_ADDR_W-1:0] nb_go_mb_addr;
  logic                        nb_go_field;
  logic                        nb_clear;
  logic                        nb_free;
  logic                        nb_ok;
  nb_use_t                     nb_ctx;

  logic                        syn_free;
  logic                        push_skip;
  logic        [MB_ADDR_W-1:0] skip_addr;
  logic                        skip_field;
  logic                        b_slice;
  logic                        push_start;
  logic                        push_end;
  err_vec_t                    end_err;
  logic        [  MB_ADDR_W:0] end_next_mb;
  logic                        push_pic_end;

  assign ue     = ue_decode(bits.window);
  assign ue_len = ue_length(bits.window[63:48]);

  ids_cavlc_slice u_slice (
      .clk            (clk),
      .rst_n          (rst_n),
      .pic_start      (pic.start),
      .width_mbs      (pic.params.width_mbs),
      .height_mbs     (pic.params.height_mbs),
      .slice_start    (bits.start),
      .slice_hdr      (bits.hdr),
      .pic_end        (bits.pic_end),
      .slice_done     (bits.done),
      .slice_err      (bits.done_err),
      .slice_type     (slice_type),
      .num_ref_l0     (num_ref_l0),
      .num_ref_l1     (num_ref_l1),
      .bit0           (bits.window[63]),
      .avail          (bits.avail),
      .ue             (ue),
      .ue_len         (ue_len),
      .win_ok         (win_ok),
      .want           (sl_want),
      .len            (sl_len),
      .mb_go          (mb_go),
      .mb_addr        (mb_addr),
      .mb_field       (mb_field),
      .mb_retire      (mb_retire),
      .mb_done        (mb_done),
      .mb_fail        (mb_fail),
      .mb_fail_err    (mb_fail_err),
      .mb_slot_busy   (mb_slot_busy),
      .mb_hold        (mb_hold),
      .fail           (slice_fail),
      .rs_abort       (rs_abort),
      .rs_range       (rs_range),
      .nb_go          (nb_go),
      .nb_go_mb_addr  (nb_go_mb_addr),
      .nb_go_field    (nb_go_field),
      .nb_clear       (nb_clear),
      .nb_free        (nb_free),
      .nb_ok          (nb_ok),
      .nb_pair_a_avail(nb_ctx.pair_a_avail),
      .nb_pair_a_field(nb_ctx.pair_a_field),
      .nb_pair_b_avail(nb_ctx.pair_b_avail),
      .nb_pair_b_field(nb_ctx.pair_b_field),
      .syn_free       (syn_free),
      .syn_busy       (syn.valid),
      .rec_fire       (syn.valid && syn.ready && (syn.kind == SYN_MB)),
      .rec_addr       (syn.mb.mb_addr),
      .push_skip      (push_skip),
      .skip_addr      (skip_addr),
      .skip_field     (skip_field),
      .b_slice        (b_slice),
      .push_start     (push_start),
      .push_end       (push_end),
      .end_err        (end_err),
      .end_next_mb    (end_next_mb),
      .push_pic_end   (push_pic_end),
      .err            (err)
  );

  ids_cavlc_mb u_mb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .transform_8x8_mode  (pic.params.transform_8x8_mode),
      .direct_8x8_inference(pic.params.direct_8x8_inference),
      .slice_type          (slice_type),
      .num_ref_l0          (num_ref_l0),
      .num_ref_l1          (num_ref_l1),
      .go                  (mb_go),
      .go_mb_addr          (mb_addr),
      .go_field            (mb_field),
      .abort               (slice_fail),
      .retire              (mb_retire),
      .done                (mb_done),
      .fail                (mb_fail),
      .fail_err            (mb_fail_err),
      .slot_busy           (mb_slot_busy),
      .win                 (bits.window),
      .avail               (bits.avail),
      .byte_phase          (bits.byte_phase),
      .ue                  (ue),
      .ue_len              (ue_len),
      .win_ok              (win_ok),
      .want                (mb_want),
      .len                 (mb_len),
      .nb_ok               (nb_ok),
      .nb_counts           (nb_ctx.counts),
      .rs_start            (rs_start),
      .rs_nc               (rs_nc),
      .rs_max              (rs_max),
      .rs_ac               (rs_ac),
      .rs_chunk            (rs_chunk),
      .rs_accept           (rs_accept),
      .rs_tc               (rs_tc),
      .rs_fail             (rs_fail),
      .rs_fail_err         (rs_fail_err),
      .rs_parsed           (rs_parsed),
      .rs_idle             (rs_idle),
      .pcm_wr_valid        (pcm_wr_valid),
      .pcm_wr_ready        (coef.wr_ready),
      .pcm_wr_chunk        (pcm_wr_chunk),
      .pcm_wr_data         (pcm_wr_data),
      .commit              (coef.commit),
      .commit_mask         (coef.commit_mask),
      .commit_pcm          (coef.commit_pcm),
      .discard             (coef.discard),
      .rec                 (mb_rec),
      .field               (mb_rec_field),
      .resid               (mb_resid),
      .pcm                 (mb_pcm),
      .hold                (mb_hold)
  );

  // ==========================================================================
  // Neighbour context and syntax records
  // ==========================================================================
  ids_cavlc_nbreq u_nbreq (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (nb_go),
      .go_mb_addr (nb_go_mb_addr),
      .go_field   (nb_go_field),
      .clear      (nb_clear),
      .free       (nb_free),
      .ok         (nb_ok),
      .ctx        (nb_ctx),
      .req_valid  (nb.req_valid),
      .req_ready  (nb.req_ready),
      .req_mb_addr(nb.req_mb_addr),
      .req_field  (nb.req_field),
      .rsp_valid  (nb.rsp_valid),
      .rsp        (nb.rsp)
  );

  ids_cavlc_synout u_synout (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_mb     (mb_retire),
      .rec         (mb_rec),
      .field       (mb_rec_field),
      .resid       (mb_resid),
      .pcm         (mb_pcm),
      .hold        (mb_hold),
      .push_skip   (push_skip),
      .skip_addr   (skip_addr),
      .skip_field  (skip_field),
      .b_slice     (b_slice),
      .push_start  (push_start),
      .push_end    (push_end),
      .end_err     (end_err),
      .end_next_mb (end_next_mb),
      .push_pic_end(push_pic_end),
      .free        (syn_free),
      .syn_valid   (syn.valid),
      .syn_ready   (syn.ready),
      .syn_kind    (syn.kind),
      .syn_mb      (syn.mb),
      .syn_err     (syn.err),
      .syn_next_mb (syn.next_mb)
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
      .want       (rs_want),
      .len        (rs_len),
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
