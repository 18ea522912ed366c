// ============================================================================
// ids_cavlc_mb.sv : CAVLC slice data and macroblock layer parser
// ============================================================================

module ids_cavlc_mb
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            pic_start,
    input logic [MB_X_W:0] width_mbs,
    input logic [MB_Y_W:0] height_mbs,
    input logic            transform_8x8_mode,
    input logic            direct_8x8_inference,

    // Slice control
    input  logic       slice_start,
    // Only the fields that steer the macroblock layer are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  slice_hdr_t slice_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       pic_end,
    output logic       slice_done,
    output err_vec_t   slice_err,

    // Bit window
    input  logic [63:0] win,
    input  logic [ 6:0] avail,
    input  logic [ 2:0] byte_phase,
    input  logic        win_ok,
    output logic        take,
    output logic [ 6:0] take_len,

    // Residual block decoder
    output logic                      rs_start,
    output logic signed [        5:0] rs_nc,
    output logic        [        4:0] rs_max,
    output logic                      rs_ac,
    output logic        [CHUNK_W-1:0] rs_chunk,
    output logic                      rs_abort,
    input  logic                      rs_accept,
    input  logic                      rs_done,
    input  logic        [        4:0] rs_tc,
    input  logic                      rs_fail,
    input  err_vec_t                  rs_fail_err,
    input  logic                      rs_range,
    input  logic                      rs_idle,
    input  logic                      rs_wr_fire,
    input  logic        [CHUNK_W-1:0] rs_wr_chunk,

    // I_PCM chunks and slot control
    output logic                      pcm_wr_valid,
    input  logic                      pcm_wr_ready,
    output logic        [CHUNK_W-1:0] pcm_wr_chunk,
    output chunk_t                    pcm_wr_data,
    output logic                      commit,
    output chunk_mask_t               commit_mask,
    output logic                      commit_pcm,
    output logic                      discard,

    // Syntax records
    output logic                       syn_valid,
    input  logic                       syn_ready,
    output syn_kind_e                  syn_kind,
    output mb_syntax_t                 syn_mb,
    output err_vec_t                   syn_err,
    output logic       [MB_ADDR_W-1:0] syn_next_mb,

    // Neighbour context
    output logic                    nb_req_valid,
    input  logic                    nb_req_ready,
    output logic    [MB_ADDR_W-1:0] nb_req_mb_addr,
    output logic                    nb_req_field,
    input  logic                    nb_rsp_valid,
    input  nb_ctx_t                 nb_rsp,

    output err_vec_t err
);

  typedef enum logic [4:0] {
    S_IDLE,
    S_SLICE_START,
    S_LOOP,
    S_SKIP_RUN,
    S_SKIP,
    S_SKIP_INFER,
    S_MB_START,
    S_FIELD,
    S_MB_TYPE,
    S_PCM_ALIGN,
    S_PCM,
    S_T8_INTRA,
    S_INTRA_MODES,
    S_CHROMA_PRED,
    S_SUB_TYPE,
    S_REF,
    S_MVD,
    S_CBP,
    S_T8_INTER,
    S_QP,
    S_RESID,
    S_RESID_WAIT,
    S_MB_END,
    S_NEXT,
    S_CLOSE,
    S_DONE
  } state_e;

  state_e                      state_q;
  slice_type_e                 slice_type_q;
  logic                        mbaff_q;
  logic        [          4:0] num_ref_l0_q;
  logic        [          4:0] num_ref_l1_q;
  logic        [  MB_ADDR_W:0] pic_size_q;
  logic        [  MB_ADDR_W:0] curr_q;
  logic        [  MB_ADDR_W:0] pic_next_q;
  logic        [         16:0] skip_left_q;
  logic                        field_q;  // field flag of the current macroblock
  logic                        pair_field_q;  // flag of the current MBAFF pair
  logic                        hold_q;  // skipped top macroblock awaiting its flag
  logic        [MB_ADDR_W-1:0] hold_addr_q;
  err_vec_t                    close_err_q;

  mb_syntax_t                  rec_q;
  // The type stays whole, though some fields are copied to the record at once
  /* verilator lint_off UNUSEDSIGNAL */
  mbt_t                        mbt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sub_t        [          3:0] sub_q;
  logic        [          2:0] step_q;  // intra mode group or sub_mb_type index
  logic                        mvd_y_q;  // second component of the current mvd
  logic        [          7:0] ref_mask_q;  // {list 1, list 0} by partition
  logic        [         31:0] mvd_mask_q;  // list, partition, sub-partition
  chunk_mask_t                 written_q;
  logic                        no_sub8x8_q;

  blk_phase_e                  blk_phase;
  logic        [          3:0] blk_idx;
  logic                        blk_coded;
  logic                        blk_last;
  logic                        pcm_step_ok;
  logic                        pcm_finished;
  logic                        pcm_busy;
  logic                        nb_ok;

  nb_use_t                     nb_q;

  // ==========================================================================
  // Element decoders on the window
  // ==========================================================================
  ue_t                         ue;
  logic signed [         17:0] se;
  logic                        ue_trunc;
  logic                        bit0;

  assign ue       = ue_decode(win);
  assign se       = se_map(ue.value);
  assign ue_trunc = (ue.len > avail);
  assign bit0     = win[63];

  // ==========================================================================
  // Derived slice and macroblock values
  // ==========================================================================
  logic b_slice;
  logic i_slice;
  logic mbaff;
  logic in_picture;
  mbt_t mbt_dec;
  sub_t sub_dec;
  logic syn_free;

  assign b_slice    = (slice_type_q == SLICE_B);
  assign i_slice    = (slice_type_q == SLICE_I);
  assign mbaff      = mbaff_q;
  assign in_picture = (curr_q < pic_size_q);

  always_comb begin
    logic [5:0] t;
    t = ue.value[5:0];
    case (slice_type_q)
      SLICE_I: mbt_dec = intra_type(t);
      SLICE_P: mbt_dec = p_type(t);
      default: mbt_dec = b_type(t);
    endcase
    if (ue.value > 17'd63 || !ue.valid) mbt_dec.valid = 1'b0;
  end

  assign sub_dec = sub_type(b_slice, ue.value);

  // ==========================================================================
  // Intra prediction modes, four a cycle
  // ==========================================================================
  logic [3:0]      mode_flag;
  logic [3:0][2:0] mode_rem;
  logic [6:0]      mode_len;

  always_comb begin
    logic [6:0] offset;
    offset = '0;
    for (int k = 0; k < 4; k++) begin
      {mode_flag[k], mode_rem[k]} = 4'((win << offset) >> 60);
      offset = offset + (mode_flag[k] ? 7'd1 : 7'd4);
    end
    mode_len = offset;
  end

  // ==========================================================================
  // Reference indices and motion vector differences
  // ==========================================================================
  logic [ 2:0] ref_pick;  // {list, partition}
  logic [ 4:0] mvd_pick;  // {list, partition, sub-partition}
  logic [ 5:0] ref_max;
  logic        ref_one_bit;
  logic [ 3:0] ref_quads;
  logic [15:0] mvd_blocks;

  always_comb begin
    ref_pick = '0;
    for (int i = 7; i >= 0; i--) if (ref_mask_q[i]) ref_pick = 3'(i);
    mvd_pick = '0;
    for (int i = 31; i >= 0; i--) if (mvd_mask_q[i]) mvd_pick = 5'(i);
  end

  always_comb begin
    logic [4:0] num;
    num         = ref_pick[2] ? num_ref_l1_q : num_ref_l0_q;
    ref_max     = field_q ? {num, 1'b1} : {1'b0, num};
    ref_one_bit = (ref_max == 6'd1);
    ref_quads   = mbt_q.is8x8 ? (4'b0001 << ref_pick[1:0]) : part_quads(mbt_q.part, ref_pick[1:0]);
    if (mbt_q.is8x8) begin
      mvd_blocks =
          sub_blocks(mvd_pick[3:2], sub_part_e'(sub_q[mvd_pick[3:2]].shape), mvd_pick[1:0]);
    end else begin
      mvd_blocks = quad_blocks(part_quads(mbt_q.part, mvd_pick[3:2]));
    end
  end

  logic [1:0] multi_ref;
  sub_t [3:0] subs_now;
  assign multi_ref[0] = (num_ref_l0_q != '0) || field_q;
  assign multi_ref[1] = (num_ref_l1_q != '0) || field_q;
  assign subs_now     = {sub_dec, sub_q[2:0]};

  // ==========================================================================
  // State machine
  // ==========================================================================
  logic       bad_value;
  logic [2:0] pad;

  always_comb begin
    case (state_q)
      S_MB_TYPE:     bad_value = !mbt_dec.valid;
      S_CHROMA_PRED: bad_value = (ue.value > 17'd3);
      S_SUB_TYPE:    bad_value = !sub_dec.valid;
      S_CBP:         bad_value = (ue.value > 17'd47);
      default:       bad_value = (se > 18'sd25) || (se < -18'sd26);
    endcase
  end

  assign pad = 3'd0 - byte_phase;

  logic     fail;
  err_vec_t fail_err;
  logic     push_mb;
  logic     push_skip;
  logic     push_held;
  logic     push_start;
  logic     push_end;
  logic     push_pic_end;
  logic     mb_start_go;
  logic     blk_advance;
  logic     nb_go;
  logic     nb_free;
  logic     pic_end_q;
  logic     discard_pend_q;
  logic     close_wait;
  logic     end_sent_q;
  logic     infer_take;
  logic     skip_top;

  assign skip_top = mbaff && !curr_q[0];

  always_comb begin
    take         = 1'b0;
    take_len     = '0;
    fail         = 1'b0;
    fail_err     = '0;
    push_mb      = 1'b0;
    push_skip    = 1'b0;
    push_held    = 1'b0;
    push_start   = 1'b0;
    push_end     = 1'b0;
    push_pic_end = 1'b0;
    rs_start     = 1'b0;
    blk_advance  = 1'b0;
    nb_go        = 1'b0;
    mb_start_go  = 1'b0;
    infer_take   = 1'b0;

    case (state_q)
      S_IDLE: push_pic_end = pic_end_q && syn_free && !slice_start;

      S_SLICE_START: push_start = syn_free;

      S_SKIP_RUN: begin
        if (win_ok) begin
          if (!ue.valid || ue_trunc) begin
            fail                                      = 1'b1;
            fail_err[ue_trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
          end else begin
            take     = 1'b1;
            take_len = ue.len;
          end
        end
      end

      S_SKIP: begin
        if (skip_left_q != '0) begin
          if (!in_picture) begin
            fail                   = 1'b1;
            fail_err[ERR_MB_COUNT] = 1'b1;
          end else if (skip_top) begin
            nb_go = nb_free;
          end else begin
            push_skip = syn_free;
          end
        end
      end

      S_SKIP_INFER: begin
        // A top skip whose bottom is skipped too goes out now; otherwise it
        // waits for the bottom's mb_field_decoding_flag.
        if (nb_ok) push_skip = syn_free && (skip_left_q != 17'd1);
        infer_take = nb_ok && (push_skip || skip_left_q == 17'd1);
      end

      S_MB_START: begin
        if (!in_picture) begin
          fail                   = 1'b1;
          fail_err[ERR_MB_COUNT] = 1'b1;
        end else if (nb_free) begin
          mb_start_go = 1'b1;
          nb_go       = !(mbaff && (!curr_q[0] || hold_q));
        end
      end

      S_FIELD: begin
        if (win_ok) begin
          if (avail == '0) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else if ((!hold_q || syn_free) && nb_free) begin
            take      = 1'b1;
            take_len  = 7'd1;
            push_held = hold_q;
            nb_go     = 1'b1;
          end
        end
      end

      S_MB_TYPE, S_CHROMA_PRED, S_SUB_TYPE, S_CBP, S_QP: begin
        if (win_ok) begin
          if (!ue.valid || ue_trunc) begin
            fail                                      = 1'b1;
            fail_err[ue_trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
          end else if (bad_value) begin
            fail                 = 1'b1;
            fail_err[ERR_SYNTAX] = 1'b1;
          end else begin
            take     = 1'b1;
            take_len = ue.len;
          end
        end
      end

      S_T8_INTRA, S_T8_INTER: begin
        if (win_ok) begin
          if (avail == '0) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else begin
            take     = 1'b1;
            take_len = 7'd1;
          end
        end
      end

      S_INTRA_MODES: begin
        if (win_ok) begin
          if (mode_len > avail) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else begin
            take     = 1'b1;
            take_len = mode_len;
          end
        end
      end

      S_REF: begin
        if (win_ok) begin
          if (ref_one_bit) begin
            if (avail == '0) begin
              fail                = 1'b1;
              fail_err[ERR_TRUNC] = 1'b1;
            end else begin
              take     = 1'b1;
              take_len = 7'd1;
            end
          end else if (!ue.valid || ue_trunc) begin
            fail                                      = 1'b1;
            fail_err[ue_trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
          end else if (ue.value > 17'(ref_max)) begin
            fail                 = 1'b1;
            fail_err[ERR_SYNTAX] = 1'b1;
          end else begin
            take     = 1'b1;
            take_len = ue.len;
          end
        end
      end

      S_MVD: begin
        if (win_ok) begin
          if (!ue.valid || ue_trunc) begin
            fail                                      = 1'b1;
            fail_err[ue_trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
          end else if (se > 18'sd32767 || se < -18'sd32768) begin
            fail                 = 1'b1;
            fail_err[ERR_SYNTAX] = 1'b1;
          end else begin
            take     = 1'b1;
            take_len = ue.len;
          end
        end
      end

      S_PCM_ALIGN: begin
        if (win_ok) begin
          if (7'(pad) > avail) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else if (pad != '0 && (win[63:56] >> (4'd8 - 4'(pad))) != '0) begin
            fail                 = 1'b1;
            fail_err[ERR_SYNTAX] = 1'b1;
          end else begin
            take     = (pad != '0);
            take_len = 7'(pad);
          end
        end
      end

      S_PCM: begin
        if (pcm_step_ok && win_ok) begin
          if (avail < 7'd32) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else begin
            take     = 1'b1;
            take_len = 7'd32;
          end
        end
      end

      // The block's coeff_token is read in the cycle the block starts
      S_RESID: begin
        if (!blk_coded) begin
          blk_advance = 1'b1;
        end else if (nb_ok) begin
          rs_start = 1'b1;
          if (rs_fail) begin
            fail     = 1'b1;
            fail_err = rs_fail_err;
          end else if (rs_done) begin
            blk_advance = 1'b1;
          end
        end
      end

      S_RESID_WAIT: begin
        if (rs_fail) begin
          fail     = 1'b1;
          fail_err = rs_fail_err;
        end else if (rs_done) begin
          blk_advance = 1'b1;
        end
      end

      S_MB_END: push_mb = rs_idle && !pcm_busy && syn_free;

      S_CLOSE: begin
        if (!close_wait) begin
          if (hold_q) push_held = syn_free;
          else push_end = syn_free && nb_free && (close_err_q != '0) && !end_sent_q;
        end
      end

      default: ;
    endcase
  end

  assign rs_abort = (state_q == S_CLOSE);

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      hold_q      <= 1'b0;
      close_err_q <= '0;
    end else if (fail) begin
      state_q     <= S_CLOSE;
      close_err_q <= fail_err;
    end else begin
      case (state_q)
        S_IDLE: if (slice_start) state_q <= S_SLICE_START;

        S_SLICE_START: if (push_start) state_q <= S_LOOP;

        // A slice that starts at or before a macroblock already decoded is
        // not parsed. ids_mbp drops and flags it, and no residual slot is
        // committed for macroblocks it would discard.
        S_LOOP: begin
          if ((MB_ADDR_W + 1)'(slice_hdr.first_mb) < pic_next_q) state_q <= S_CLOSE;
          else state_q <= i_slice ? S_MB_START : S_SKIP_RUN;
        end

        S_SKIP_RUN: if (take) state_q <= (ue.value != '0) ? S_SKIP : S_MB_START;

        S_SKIP: begin
          if (skip_left_q == '0) begin
            if (win_ok) state_q <= (avail == '0) ? S_CLOSE : S_MB_START;
          end else if (nb_go) begin
            state_q <= S_SKIP_INFER;
          end
        end

        S_SKIP_INFER: begin
          if (infer_take) begin
            hold_q  <= (skip_left_q == 17'd1);
            state_q <= S_SKIP;
          end
        end

        S_MB_START:
        if (mb_start_go) state_q <= (mbaff && (!curr_q[0] || hold_q)) ? S_FIELD : S_MB_TYPE;

        S_FIELD: begin
          if (take) begin
            state_q <= S_MB_TYPE;
            hold_q  <= 1'b0;
          end
        end

        S_MB_TYPE: begin
          if (take) begin
            if (mbt_dec.pcm) state_q <= S_PCM_ALIGN;
            else if (mbt_dec.i_nxn) state_q <= transform_8x8_mode ? S_T8_INTRA : S_INTRA_MODES;
            else if (mbt_dec.i16) state_q <= S_CHROMA_PRED;
            else if (mbt_dec.is8x8) state_q <= S_SUB_TYPE;
            else if (mbt_dec.direct16) state_q <= S_CBP;
            else if (ref_present(1'b0, 1'b0, mbt_dec.part, mbt_dec.pred, '0, multi_ref) != '0)
              state_q <= S_REF;
            else state_q <= S_MVD;
          end
        end

        S_T8_INTRA: if (take) state_q <= S_INTRA_MODES;

        S_INTRA_MODES: begin
          if (take && (rec_q.transform_8x8 || step_q == 3'd3)) state_q <= S_CHROMA_PRED;
        end

        S_CHROMA_PRED: if (take) state_q <= mbt_q.i16 ? S_QP : S_CBP;

        S_SUB_TYPE: begin
          if (take && step_q == 3'd3) begin
            if (ref_present(1'b1, mbt_q.ref0, mbt_q.part, mbt_q.pred, subs_now, multi_ref) != '0)
              state_q <= S_REF;
            else if (mvd_present(1'b1, mbt_q.part, mbt_q.pred, subs_now) != '0) state_q <= S_MVD;
            else state_q <= S_CBP;
          end
        end

        S_REF: begin
          if (take && (ref_mask_q & (ref_mask_q - 8'd1)) == '0) begin
            state_q <= (mvd_mask_q != '0) ? S_MVD : S_CBP;
          end
        end

        S_MVD: begin
          if ((mvd_mask_q == '0) || (take && mvd_y_q && (mvd_mask_q & (mvd_mask_q - 32'd1)) == '0)) begin
            state_q <= S_CBP;
          end
        end

        S_CBP: begin
          if (take) begin
            logic [5:0] cbp;
            cbp = mbt_q.i_nxn ? CBP_INTRA[ue.value[5:0]] : CBP_INTER[ue.value[5:0]];
            if (cbp[3:0] != '0 && transform_8x8_mode && !mbt_q.i_nxn && no_sub8x8_q &&
                (!mbt_q.direct16 || direct_8x8_inference))
              state_q <= S_T8_INTER;
            else if (cbp != '0) state_q <= S_QP;
            else state_q <= S_MB_END;
          end
        end

        S_T8_INTER: if (take) state_q <= S_QP;

        S_QP: if (take) state_q <= S_RESID;

        S_RESID: begin
          if (blk_advance && blk_last) state_q <= S_MB_END;
          else if (rs_accept && !rs_done) state_q <= S_RESID_WAIT;
        end

        S_RESID_WAIT: begin
          if (rs_done) state_q <= blk_last ? S_MB_END : S_RESID;
        end

        S_PCM_ALIGN: if (win_ok) state_q <= S_PCM;

        S_PCM: if (pcm_finished) state_q <= S_MB_END;

        // more_rbsp_data() right after the record when the window allows
        S_MB_END: begin
          if (push_mb) begin
            if (!win_ok) state_q <= S_NEXT;
            else if (avail == '0) state_q <= S_CLOSE;
            else state_q <= i_slice ? S_MB_START : S_SKIP_RUN;
          end
        end

        S_NEXT: if (win_ok) state_q <= (avail == '0) ? S_CLOSE : i_slice ? S_MB_START : S_SKIP_RUN;

        // The slice closes once its last record has been taken, because
        // ids_bsr moves on to the next slice header at the close.
        S_CLOSE: begin
          if (!close_wait && !hold_q && nb_free && !syn_valid && (end_sent_q || close_err_q == '0))
            state_q <= S_DONE;
          if (push_held) hold_q <= 1'b0;
        end

        S_DONE: begin
          state_q     <= S_IDLE;
          close_err_q <= '0;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Address after the last macroblock record of the picture
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) pic_next_q <= '0;
    else if (pic_start) pic_next_q <= '0;
    else if (syn_valid && syn_ready && (syn_kind == SYN_MB))
      pic_next_q <= (MB_ADDR_W + 1)'(syn_mb.mb_addr) + 1'b1;
  end

  // ==========================================================================
  // Slice and macroblock state
  // ==========================================================================
  // The pair flag inferred from the neighbouring pairs, left first
  logic infer_field;

  assign infer_field = nb_q.pair_a_avail ? nb_q.pair_a_field : nb_q.pair_b_avail && nb_q.pair_b_field;

  always_ff @(posedge clk) begin
    if (state_q == S_IDLE && slice_start) begin
      slice_type_q <= slice_hdr.slice_type;
      mbaff_q      <= slice_hdr.mbaff_frame;
      num_ref_l0_q <= slice_hdr.num_ref_idx_l0_minus1;
      num_ref_l1_q <= slice_hdr.num_ref_idx_l1_minus1;
      pic_size_q   <= (MB_ADDR_W + 1)'(width_mbs * height_mbs);
      curr_q       <= (MB_ADDR_W + 1)'(slice_hdr.first_mb);
      pair_field_q <= 1'b0;
    end

    if (state_q == S_SKIP_RUN && take) skip_left_q <= ue.value;

    // Skipped macroblocks
    if (push_skip) begin
      curr_q      <= curr_q + 1'b1;
      skip_left_q <= skip_left_q - 17'd1;
    end
    if (infer_take) begin
      pair_field_q <= infer_field;
      if (skip_left_q == 17'd1) begin
        hold_addr_q <= curr_q[MB_ADDR_W-1:0];
        curr_q      <= curr_q + 1'b1;
        skip_left_q <= '0;
      end
    end

    // Decoded macroblocks
    if (mb_start_go) begin
      field_q <= mbaff && pair_field_q;
    end
    if (state_q == S_FIELD && take) begin
      field_q      <= bit0;
      pair_field_q <= bit0;
    end
    if ((state_q == S_NEXT || push_mb) && win_ok && avail != '0) curr_q <= curr_q + 1'b1;
  end

  // ==========================================================================
  // Macroblock record
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (mb_start_go) begin
      rec_q         <= '0;
      rec_q.mb_addr <= curr_q[MB_ADDR_W-1:0];
      mbt_q         <= '0;
      sub_q         <= '0;
      step_q        <= '0;
      mvd_y_q       <= 1'b0;
      written_q     <= '0;
      no_sub8x8_q   <= 1'b1;
    end

    if (state_q == S_MB_TYPE && take) begin
      mbt_q          <= mbt_dec;
      rec_q.mb_type  <= ue.value[5:0];
      rec_q.mb_class <= mbt_dec.mb_class;
      rec_q.part     <= mbt_dec.part;
      rec_q.i16_mode <= mbt_dec.i16_mode;
      rec_q.cbp      <= {mbt_dec.cbp_chroma, mbt_dec.cbp_luma};
      ref_mask_q     <= ref_present(1'b0, 1'b0, mbt_dec.part, mbt_dec.pred, '0, multi_ref);
      mvd_mask_q     <= mvd_present(1'b0, mbt_dec.part, mbt_dec.pred, '0);
      for (int q = 0; q < 4; q++) begin
        logic [1:0] pred;
        pred = mbt_dec.pred[(mbt_dec.part==PART_16X8)?q/2 : (mbt_dec.part==PART_8X16)?q%2 : 0];
        rec_q.part_pred[q] <= mbt_dec.is8x8 ? 2'(PRED_L0) : pred;
      end
      if (mbt_dec.direct16 && !direct_8x8_inference) no_sub8x8_q <= 1'b0;
    end

    if ((state_q == S_T8_INTRA || state_q == S_T8_INTER) && take) rec_q.transform_8x8 <= bit0;

    if (state_q == S_INTRA_MODES && take) begin
      for (int k = 0; k < 4; k++) begin
        logic [3:0] blk;
        blk = rec_q.transform_8x8 ? 4'(4 * k) : {step_q[1:0], 2'(k)};
        rec_q.prev_intra_flag[blk] <= mode_flag[k];
        rec_q.rem_intra_mode[blk]  <= mode_flag[k] ? 3'd0 : mode_rem[k];
      end
      step_q <= step_q + 3'd1;
    end

    if (state_q == S_CHROMA_PRED && take) rec_q.chroma_mode <= ue.value[1:0];

    if (state_q == S_SUB_TYPE && take) begin
      sub_q[step_q[1:0]]           <= sub_dec;
      rec_q.sub_part[step_q[1:0]]  <= sub_dec.shape;
      rec_q.part_pred[step_q[1:0]] <= sub_dec.pred;
      step_q                       <= step_q + 3'd1;
      if (sub_dec.direct ? !direct_8x8_inference : (sub_dec.count != 3'd1)) no_sub8x8_q <= 1'b0;
      if (step_q == 3'd3) begin
        ref_mask_q <= ref_present(1'b1, mbt_q.ref0, mbt_q.part, mbt_q.pred, subs_now, multi_ref);
        mvd_mask_q <= mvd_present(1'b1, mbt_q.part, mbt_q.pred, subs_now);
      end
    end

    if (state_q == S_REF && take) begin
      for (int q = 0; q < 4; q++) begin
        if (ref_quads[q]) begin
          rec_q.ref_idx[ref_pick[2]][q] <= ref_one_bit ? REF_IDX_W'(!bit0) : REF_IDX_W'(ue.value);
        end
      end
      ref_mask_q[ref_pick] <= 1'b0;
    end

    if (state_q == S_MVD && take) begin
      for (int b = 0; b < 16; b++) begin
        if (mvd_blocks[b]) rec_q.mvd[mvd_pick[4]][b][mvd_y_q] <= MV_W'(se);
      end
      mvd_y_q <= !mvd_y_q;
      if (mvd_y_q) mvd_mask_q[mvd_pick] <= 1'b0;
    end

    if (state_q == S_CBP && take) begin
      rec_q.cbp <= mbt_q.i_nxn ? CBP_INTRA[ue.value[5:0]] : CBP_INTER[ue.value[5:0]];
    end

    if (state_q == S_QP && take) rec_q.qp_delta <= 7'(se);

    // Coefficient counts of the residual blocks
    if ((state_q == S_RESID_WAIT || state_q == S_RESID) && rs_done) begin
      case (blk_phase)
        B_LUMA_DC:   rec_q.cbf_dc[0] <= (rs_tc != '0);
        B_LUMA:      rec_q.total_coeff_luma[blk_idx] <= rs_tc;
        B_CHROMA_DC: rec_q.cbf_dc[1+32'(blk_idx[0])] <= (rs_tc != '0);
        default:     rec_q.total_coeff_chroma[blk_idx[2]][blk_idx[1:0]] <= rs_tc;
      endcase
    end
    if (rs_wr_fire) written_q[rs_wr_chunk] <= 1'b1;

    // I_PCM: every block counts as 16 coefficients
    if (state_q == S_PCM_ALIGN && win_ok) begin
      rec_q.total_coeff_luma   <= {16{5'd16}};
      rec_q.total_coeff_chroma <= {8{5'd16}};
      rec_q.cbf_luma           <= '1;
      rec_q.cbf_chroma_ac      <= '1;
      rec_q.cbf_dc             <= '1;
      rec_q.cbp                <= 6'h2f;
    end
  end

  // ==========================================================================
  // Residual blocks, neighbour context and I_PCM samples
  // ==========================================================================
  ids_cavlc_blkseq u_blkseq (
      .clk      (clk),
      .init     (state_q == S_QP && take),
      .advance  (blk_advance),
      .i16      (mbt_q.i16),
      .cbp      (rec_q.cbp),
      .tc_luma  (rec_q.total_coeff_luma),
      .tc_chroma(rec_q.total_coeff_chroma),
      .nb       (nb_q.counts),
      .phase    (blk_phase),
      .idx      (blk_idx),
      .coded    (blk_coded),
      .last     (blk_last),
      .nc       (rs_nc),
      .max_coeff(rs_max),
      .ac       (rs_ac),
      .chunk    (rs_chunk)
  );

  ids_cavlc_nbreq u_nbreq (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (nb_go),
      .go_mb_addr (curr_q[MB_ADDR_W-1:0]),
      .go_field   ((state_q == S_FIELD) ? bit0 : (mbaff && pair_field_q && state_q != S_SKIP)),
      .clear      (state_q == S_CLOSE),
      .free       (nb_free),
      .ok         (nb_ok),
      .ctx        (nb_q),
      .req_valid  (nb_req_valid),
      .req_ready  (nb_req_ready),
      .req_mb_addr(nb_req_mb_addr),
      .req_field  (nb_req_field),
      .rsp_valid  (nb_rsp_valid),
      .rsp        (nb_rsp)
  );

  ids_cavlc_pcm u_pcm (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (mb_start_go),
      .take    (state_q == S_PCM && take),
      .samples (win[63:32]),
      .step_ok (pcm_step_ok),
      .finished(pcm_finished),
      .busy    (pcm_busy),
      .wr_valid(pcm_wr_valid),
      .wr_ready(pcm_wr_ready),
      .wr_chunk(pcm_wr_chunk),
      .wr_data (pcm_wr_data)
  );

  // ==========================================================================
  // Slot commit and discard
  // ==========================================================================
  assign commit      = push_mb && (mbt_q.pcm || written_q != '0);
  assign commit_pcm  = mbt_q.pcm;
  assign commit_mask = mbt_q.pcm ? chunk_mask_t'(27'h7f8ffff) : written_q;
  // The discard waits until the chunk writes already placed have gone out
  assign discard     = discard_pend_q && rs_idle && !pcm_busy;
  assign close_wait  = discard_pend_q || !rs_idle || pcm_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == S_DONE) end_sent_q <= 1'b0;
    else if (push_end) end_sent_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) discard_pend_q <= 1'b0;
    else if (fail) discard_pend_q <= 1'b1;
    else if (discard) discard_pend_q <= 1'b0;
  end

  // ==========================================================================
  // Syntax record output
  // ==========================================================================
  logic skip_field;

  always_comb begin
    if (state_q == S_FIELD) skip_field = bit0;
    else if (state_q == S_SKIP_INFER) skip_field = infer_field;
    else skip_field = mbaff && pair_field_q;
  end

  ids_cavlc_synout u_synout (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_mb     (push_mb),
      .rec         (rec_q),
      .field       (field_q),
      .resid       (mbt_q.pcm || (written_q != '0)),
      .pcm         (mbt_q.pcm),
      .push_skip   (push_skip || push_held),
      .skip_addr   (push_held ? hold_addr_q : curr_q[MB_ADDR_W-1:0]),
      .skip_field  (skip_field),
      .b_slice     (b_slice),
      .push_start  (push_start),
      .push_end    (push_end),
      .end_err     (close_err_q),
      .end_next_mb (curr_q[MB_ADDR_W-1:0]),
      .push_pic_end(push_pic_end),
      .free        (syn_free),
      .syn_valid   (syn_valid),
      .syn_ready   (syn_ready),
      .syn_kind    (syn_kind),
      .syn_mb      (syn_mb),
      .syn_err     (syn_err),
      .syn_next_mb (syn_next_mb)
  );

  // ==========================================================================
  // Picture end, held until its record goes out
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) pic_end_q <= 1'b0;
    else if (pic_end) pic_end_q <= 1'b1;
    else if (push_pic_end) pic_end_q <= 1'b0;
  end

  // ==========================================================================
  // Slice end and error pulses
  // ==========================================================================
  assign slice_done = (state_q == S_DONE);
  assign slice_err  = close_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err <= '0;
      if (state_q == S_DONE) err <= close_err_q;
      if (rs_range) err[ERR_RANGE] <= 1'b1;
    end
  end

endmodule
