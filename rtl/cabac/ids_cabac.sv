// ============================================================================
// ids_cabac.sv : CABAC entropy decoder, up to two bins a cycle
// ============================================================================

module ids_cabac
  import ids_pkg::*;
  import ids_cabac_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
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
  // Control
  // ==========================================================================
  logic                                  eng_advance;
  logic        [          5:0]           eng_advance_len;
  logic                                  eng_init;
  logic                                  eng_init_done;
  logic                                  go;
  logic                                  abort;
  logic                                  init_start;
  logic        [          1:0]           init_model;
  logic        [          5:0]           init_qp;
  logic                                  init_done;
  logic                                  mb_start;
  logic        [MB_ADDR_W-1:0]           mb_addr;
  slice_type_e                           slice_type;
  logic                                  mbaff;
  logic                                  bottom;
  logic                                  top_skipped;
  logic                                  field;
  logic        [          4:0]           num_ref_l0_minus1;
  logic        [          4:0]           num_ref_l1_minus1;
  logic                                  qpd_prev_nz;
  nb_ctx_t                               nb_ctx;
  logic                                  field_dec;
  logic                                  resume;
  logic                                  pcm_start;
  logic                                  pcm_done;
  logic                                  mb_done;
  logic                                  eos;
  mb_syntax_t                            rec;
  logic                                  qpd_nz;
  logic                                  res_start;
  logic                                  res_done;
  logic                                  mb_err_syntax;
  logic                                  res_err_syntax;
  logic                                  res_err_range;

  logic        [         15:0]           cbf_luma;
  logic        [          1:0][3:0]      cbf_chroma_ac;
  logic        [          2:0]           cbf_dc;
  logic        [         15:0][4:0]      total_luma;
  logic        [          1:0][3:0][4:0] total_chroma;

  logic                                  pcm_valid;
  logic                                  pcm_ready;
  logic        [  CHUNK_W-1:0]           pcm_chunk;
  chunk_t                                pcm_data;
  logic                                  commit;
  logic                                  commit_pcm;
  logic                                  discard;
  logic                                  coef_idle;
  logic                                  coef_written;

  ids_cabac_ctl u_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .pic              (pic),
      .bits             (bits),
      .syn              (syn),
      .nb               (nb),
      .eng_advance      (eng_advance),
      .eng_advance_len  (eng_advance_len),
      .eng_init         (eng_init),
      .eng_init_done    (eng_init_done),
      .go               (go),
      .abort            (abort),
      .init_start       (init_start),
      .init_model       (init_model),
      .init_qp          (init_qp),
      .init_done        (init_done),
      .mb_start         (mb_start),
      .mb_addr          (mb_addr),
      .slice_type       (slice_type),
      .mbaff            (mbaff),
      .bottom           (bottom),
      .top_skipped      (top_skipped),
      .field            (field),
      .num_ref_l0_minus1(num_ref_l0_minus1),
      .num_ref_l1_minus1(num_ref_l1_minus1),
      .qpd_prev_nz      (qpd_prev_nz),
      .nb_ctx           (nb_ctx),
      .field_dec        (field_dec),
      .resume           (resume),
      .pcm_start        (pcm_start),
      .pcm_done         (pcm_done),
      .mb_done          (mb_done),
      .eos              (eos),
      .rec              (rec),
      .qpd_nz           (qpd_nz),
      .res_start        (res_start),
      .cbf_luma         (cbf_luma),
      .cbf_chroma_ac    (cbf_chroma_ac),
      .cbf_dc           (cbf_dc),
      .total_luma       (total_luma),
      .total_chroma     (total_chroma),
      .err_syntax       (mb_err_syntax || res_err_syntax),
      .err_range        (res_err_range),
      .pcm_valid        (pcm_valid),
      .pcm_ready        (pcm_ready),
      .pcm_chunk        (pcm_chunk),
      .pcm_data         (pcm_data),
      .commit           (commit),
      .commit_pcm       (commit_pcm),
      .discard          (discard),
      .coef_idle        (coef_idle),
      .coef_written     (coef_written),
      .err              (err)
  );

  // ==========================================================================
  // Context initialization and memory
  // ==========================================================================
  logic             init_valid;
  logic       [5:0] init_row;
  ctx_state_t [7:0] init_state;
  cat_t             view_cat;

  ids_cabac_init u_init (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (init_start),
      .model   (init_model),
      .qp      (init_qp),
      .wr_valid(init_valid),
      .wr_row  (init_row),
      .wr_state(init_state),
      .done    (init_done)
  );

  logic             mb_fire;
  logic             mb_hold;
  req_t             mb_cur;
  req_t       [3:0] mb_next;
  logic             res_fire;
  logic             res_hold;
  req_t             res_cur;
  req_t       [3:0] res_next;
  logic             res_active;
  req_t             eng_req;
  logic             eng_ready;
  logic             seq_go;

  logic             rsp_valid;
  logic             rsp_bin1;
  logic             rsp_bin2;
  logic             rsp_two;
  logic             rsp_terminated;
  ctx_state_t       rsp_state1;
  ctx_state_t       rsp_state2;
  ctx_state_t       req_state1;
  ctx_state_t       req_state2_if0;
  ctx_state_t       req_state2_if1;
  logic       [8:0] range_q;
  logic       [8:0] offset_q;

  ids_cabac_ctx #(
      .SMALL(SMALL)
  ) u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_valid    (init_valid),
      .init_row      (init_row),
      .init_state    (init_state),
      .view_cat      (view_cat),
      .view_field    (rec.field),
      .mb_fire       (mb_fire),
      .mb_hold       (mb_hold),
      .mb_cur        (mb_cur),
      .mb_next       (mb_next),
      .res_fire      (res_fire),
      .res_hold      (res_hold),
      .res_cur       (res_cur),
      .res_next      (res_next),
      .res_active    (res_active),
      .rsp_valid     (rsp_valid),
      .rsp_bin1      (rsp_bin1),
      .rsp_bin2      (rsp_bin2),
      .rsp_two       (rsp_two),
      .rsp_state1    (rsp_state1),
      .rsp_state2    (rsp_state2),
      .req_state1    (req_state1),
      .req_state2_if0(req_state2_if0),
      .req_state2_if1(req_state2_if1)
  );

  // ==========================================================================
  // Arithmetic engine
  // ==========================================================================
  // Only one sequencer holds a request at a time, the residual one between
  // mb_qp_delta and end_of_slice_flag.
  assign res_active = res_cur.bin1.valid;
  assign eng_req    = res_active ? res_cur : mb_cur;
  assign seq_go     = go && eng_ready;

  ids_cabac_engine #(
      .TWO_BINS(!SMALL)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .bits_valid      (bits.valid),
      .bits_window     (bits.window),
      .bits_advance    (eng_advance),
      .bits_advance_len(eng_advance_len),
      .init            (eng_init),
      .init_done       (eng_init_done),
      .req_valid       (mb_fire || res_fire),
      .req_ready       (eng_ready),
      .req_kind1       (eng_req.bin1.kind),
      .req_state1      (req_state1),
      .req_two_if0     (eng_req.bin2_if0.valid),
      .req_two_if1     (eng_req.bin2_if1.valid),
      .req_kind2_if0   (eng_req.bin2_if0.kind),
      .req_kind2_if1   (eng_req.bin2_if1.kind),
      .req_state2_if0  (req_state2_if0),
      .req_state2_if1  (req_state2_if1),
      .req_same2_if0   (eng_req.same_if0),
      .req_same2_if1   (eng_req.same_if1),
      .rsp_valid       (rsp_valid),
      .rsp_bin1        (rsp_bin1),
      .rsp_bin2        (rsp_bin2),
      .rsp_two         (rsp_two),
      .rsp_terminated  (rsp_terminated),
      .rsp_state1      (rsp_state1),
      .rsp_state2      (rsp_state2),
      .range_q         (range_q),
      .offset_q        (offset_q)
  );

  // The engine checker binds to the engine itself
  logic unused;
  assign unused = ^{rsp_terminated, range_q, offset_q};

  // ==========================================================================
  // Sequencers
  // ==========================================================================
  ids_cabac_mb #(
      .SMALL(SMALL)
  ) u_mb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .abort               (abort),
      .start               (mb_start),
      .mb_addr             (mb_addr),
      .slice_type          (slice_type),
      .mbaff               (mbaff),
      .bottom              (bottom),
      .top_skipped         (top_skipped),
      .field               (field),
      .num_ref_l0_minus1   (num_ref_l0_minus1),
      .num_ref_l1_minus1   (num_ref_l1_minus1),
      .transform_8x8_mode  (pic.params.transform_8x8_mode),
      .direct_8x8_inference(pic.params.direct_8x8_inference),
      .qpd_prev_nz         (qpd_prev_nz),
      .nb                  (nb_ctx),
      .field_dec           (field_dec),
      .resume              (resume),
      .res_start           (res_start),
      .res_done            (res_done),
      .pcm_start           (pcm_start),
      .pcm_done            (pcm_done),
      .mb_done             (mb_done),
      .eos                 (eos),
      .rec                 (rec),
      .qpd_nz              (qpd_nz),
      .go                  (seq_go),
      .fire                (mb_fire),
      .hold                (mb_hold),
      .cur                 (mb_cur),
      .next                (mb_next),
      .rsp_valid           (rsp_valid),
      .rsp_bin1            (rsp_bin1),
      .rsp_bin2            (rsp_bin2),
      .rsp_two             (rsp_two),
      .err_syntax          (mb_err_syntax)
  );

  logic                         lvl_buf;
  logic                         lvl_we;
  logic        [           5:0] lvl_pos;
  logic signed [   LEVEL_W-1:0] lvl_value;
  logic                         blk_done;
  logic        [BLK_SLOT_W-1:0] blk_slot;
  logic                         blk_8x8;
  logic        [           1:0] buf_free;

  ids_cabac_resid #(
      .SMALL(SMALL)
  ) u_resid (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .start        (res_start),
      .i16          (rec.mb_class == MBC_I_16X16),
      .t8x8         (rec.transform_8x8),
      .cbp          (rec.cbp),
      .intra        ((rec.mb_class == MBC_I_NXN) || (rec.mb_class == MBC_I_16X16)),
      .field        (rec.field),
      .nb           (nb_ctx),
      .done         (res_done),
      .go           (seq_go),
      .fire         (res_fire),
      .hold         (res_hold),
      .cur          (res_cur),
      .next         (res_next),
      .view_cat     (view_cat),
      .rsp_valid    (rsp_valid),
      .rsp_bin1     (rsp_bin1),
      .rsp_bin2     (rsp_bin2),
      .rsp_two      (rsp_two),
      .buf_free     (buf_free),
      .lvl_buf      (lvl_buf),
      .lvl_we       (lvl_we),
      .lvl_pos      (lvl_pos),
      .lvl_value    (lvl_value),
      .blk_done     (blk_done),
      .blk_slot     (blk_slot),
      .blk_8x8      (blk_8x8),
      .cbf_luma     (cbf_luma),
      .cbf_chroma_ac(cbf_chroma_ac),
      .cbf_dc       (cbf_dc),
      .total_luma   (total_luma),
      .total_chroma (total_chroma),
      .err_syntax   (res_err_syntax),
      .err_range    (res_err_range)
  );

  // ==========================================================================
  // Residual buffer writes
  // ==========================================================================
  ids_cabac_coef u_coef (
      .clk       (clk),
      .rst_n     (rst_n),
      .lvl_buf   (lvl_buf),
      .lvl_we    (lvl_we),
      .lvl_pos   (lvl_pos),
      .lvl_value (lvl_value),
      .blk_done  (blk_done),
      .blk_slot  (blk_slot),
      .blk_8x8   (blk_8x8),
      .buf_free  (buf_free),
      .pcm_valid (pcm_valid),
      .pcm_ready (pcm_ready),
      .pcm_chunk (pcm_chunk),
      .pcm_data  (pcm_data),
      .commit    (commit),
      .commit_pcm(commit_pcm),
      .discard   (discard),
      .idle      (coef_idle),
      .written   (coef_written),
      .coef      (coef)
  );


endmodule
