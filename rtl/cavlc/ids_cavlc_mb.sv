// ============================================================================
// ids_cavlc_mb.sv : CAVLC macroblock_layer parser and residual slot
// ============================================================================

module ids_cavlc_mb
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
  import ids_cavlc_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice parameters
    input logic              transform_8x8_mode,
    input logic              direct_8x8_inference,
    input slice_type_e       slice_type,
    input logic        [4:0] num_ref_l0,
    input logic        [4:0] num_ref_l1,

    // Macroblock control
    input  logic                     go,
    input  logic     [MB_ADDR_W-1:0] go_mb_addr,
    input  logic                     go_field,
    input  logic                     abort,       // the slice fails
    input  logic                     retire,      // the record is taken
    output logic                     done,        // every element of the macroblock read
    output logic                     fail,
    output err_vec_t                 fail_err,
    output logic                     slot_busy,   // residual writes, commit or discard ahead

    // Bit window
    input  logic [63:0] win,
    input  logic [ 6:0] avail,
    input  logic [ 2:0] byte_phase,
    input  ue_t         ue,
    input  logic [ 5:0] ue_len,      // of legal codes only
    input  logic        win_ok,
    output logic        want,
    output logic [ 5:0] len,

    // Neighbour context
    input logic       nb_ok,
    input nb_counts_t nb_counts,

    // Residual block decoder
    output logic                      rs_start,
    output logic signed [        5:0] rs_nc,
    output logic        [        4:0] rs_max,
    output logic                      rs_ac,
    output logic        [CHUNK_W-1:0] rs_chunk,
    input  logic                      rs_accept,
    input  logic        [        4:0] rs_tc,
    input  logic                      rs_fail,
    input  err_vec_t                  rs_fail_err,
    input  logic                      rs_parsed,
    input  logic                      rs_idle,

    // I_PCM chunks and slot control
    output logic                      pcm_wr_valid,
    input  logic                      pcm_wr_ready,
    output logic        [CHUNK_W-1:0] pcm_wr_chunk,
    output chunk_t                    pcm_wr_data,
    output logic                      commit,
    output chunk_mask_t               commit_mask,
    output logic                      commit_pcm,
    output logic                      discard,

    // Macroblock record
    output mb_syntax_t rec,
    output logic       field,
    output logic       resid,
    output logic       pcm,
    output logic       hold    // the record waits for its commit
);

  typedef enum logic [3:0] {
    M_IDLE,
    M_TYPE,
    M_PCM_ALIGN,
    M_PCM,
    M_T8_INTRA,
    M_INTRA_MODES,
    M_CHROMA_PRED,
    M_SUB_TYPE,
    M_REF,
    M_MVD,
    M_CBP,
    M_T8_INTER,
    M_QP,
    M_RESID,
    M_END
  } state_e;

  state_e             state_q;
  logic               field_q;
  mb_syntax_t         rec_q;
  // The type stays whole, though some fields are copied to the record at once
  /* verilator lint_off UNUSEDSIGNAL */
  mbt_t               mbt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sub_t        [ 3:0] sub_q;
  logic        [ 2:0] step_q;  // intra mode group or sub_mb_type index
  logic               mvd_y_q;  // second component of the current mvd
  logic        [ 7:0] ref_mask_q;  // {list 1, list 0} by partition
  logic        [31:0] mvd_mask_q;  // list, partition, sub-partition
  chunk_mask_t        chunks_q;  // chunks of the blocks with coefficients
  logic               no_sub8x8_q;
  logic               discard_pend_q;
  logic               commit_pend_q;

  blk_phase_e         blk_phase;
  logic        [ 3:0] blk_idx;
  logic               blk_coded;
  logic               blk_last;
  logic               blk_advance;
  logic               pcm_step_ok;
  logic               pcm_finished;
  logic               pcm_busy;

  // ==========================================================================
  // Element decoders on the window
  // ==========================================================================
  logic signed [17:0] se;
  logic               ue_trunc;
  logic               bit0;
  logic               b_slice;
  mbt_t               mbt_dec;
  sub_t               sub_dec;

  assign se       = se_map(ue.value);
  assign ue_trunc = (ue.len > avail);
  assign bit0     = win[63];
  assign b_slice  = (slice_type == SLICE_B);

  always_comb begin
    logic [5:0] t;
    t = ue.value[5:0];
    case (slice_type)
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
  // mvd pairs: the vertical component is read behind a horizontal one of at
  // most seven bits. ue(v) codes have odd lengths, so it starts at one of four
  // offsets. The pair is taken only when the second code is legal and ahead
  // of the stop bit, so a failure stays with the element that causes it.
  // ==========================================================================
  localparam int unsigned PAIR_OFFSETS = 4;

  logic        [PAIR_OFFSETS-1:0][ 4:0] pair_lz;
  logic        [PAIR_OFFSETS-1:0][ 5:0] pair_len;
  logic        [PAIR_OFFSETS-1:0]       pair_fits;
  logic        [PAIR_OFFSETS-1:0][16:0] pair_value;
  logic        [             4:0]       head_lz;
  logic        [             1:0]       pair_at;
  logic                                 mvd_pair;
  logic signed [        MV_W-1:0]       se_pair;

  always_comb begin
    for (int o = 0; o < int'(PAIR_OFFSETS); o++) begin
      pair_lz[o] = lzc16(win[62-2*o-:16]);
      pair_len[o] = 6'(2 * o + 1) + {pair_lz[o], 1'b1};
      pair_fits[o] = (pair_lz[o] <= 5'd15) && (7'(pair_len[o]) <= avail);
      pair_value[o] = 17'(((win << (2 * o + 1)) >> (7'd63 - {1'b0, pair_lz[o], 1'b0}))) - 17'd1;
    end
  end

  assign head_lz  = lzc16(win[63:48]);
  assign pair_at  = head_lz[1:0];
  assign mvd_pair = (state_q == M_MVD) && !mvd_y_q && (head_lz < 5'd4) && pair_fits[pair_at];
  assign se_pair  = MV_W'(se_map(pair_value[pair_at]));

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
    num         = ref_pick[2] ? num_ref_l1 : num_ref_l0;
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
  assign multi_ref[0] = (num_ref_l0 != '0) || field_q;
  assign multi_ref[1] = (num_ref_l1 != '0) || field_q;
  assign subs_now     = {sub_dec, sub_q[2:0]};

  // ==========================================================================
  // State machine
  // ==========================================================================
  logic       take;
  logic       bad_value;
  logic [2:0] pad;

  always_comb begin
    case (state_q)
      M_TYPE:        bad_value = !mbt_dec.valid;
      M_CHROMA_PRED: bad_value = (ue.value > 17'd3);
      M_SUB_TYPE:    bad_value = !sub_dec.valid;
      M_CBP:         bad_value = (ue.value > 17'd47);
      default:       bad_value = (se > 18'sd25) || (se < -18'sd26);
    endcase
  end

  assign pad = 3'd0 - byte_phase;

  // ==========================================================================
  // Window claim and element length, from the state alone
  // ==========================================================================
  always_comb begin
    want = 1'b0;
    len  = ue_len;
    case (state_q)
      M_TYPE, M_CHROMA_PRED, M_SUB_TYPE, M_CBP, M_QP: want = 1'b1;
      M_T8_INTRA, M_T8_INTER: begin
        want = 1'b1;
        len  = 6'd1;
      end
      M_INTRA_MODES: begin
        want = 1'b1;
        len  = 6'(mode_len);
      end
      M_MVD: begin
        want = 1'b1;
        if (mvd_pair) len = pair_len[pair_at];
      end
      M_REF: begin
        want = 1'b1;
        if (ref_one_bit) len = 6'd1;
      end
      M_PCM_ALIGN: begin
        want = 1'b1;
        len  = 6'(pad);
      end
      M_PCM: begin
        want = pcm_step_ok && !commit_pend_q;
        len  = 6'd32;
      end
      default: ;
    endcase
  end

  always_comb begin
    take        = 1'b0;
    fail        = 1'b0;
    fail_err    = '0;
    rs_start    = 1'b0;
    blk_advance = 1'b0;

    case (state_q)
      M_TYPE, M_CHROMA_PRED, M_SUB_TYPE, M_CBP, M_QP: begin
        if (win_ok) begin
          if (!ue.valid || ue_trunc) begin
            fail                                      = 1'b1;
            fail_err[ue_trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
          end else if (bad_value) begin
            fail                 = 1'b1;
            fail_err[ERR_SYNTAX] = 1'b1;
          end else begin
            take = 1'b1;
          end
        end
      end

      M_T8_INTRA, M_T8_INTER: begin
        if (win_ok) begin
          if (avail == '0) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else begin
            take = 1'b1;
          end
        end
      end

      M_INTRA_MODES: begin
        if (win_ok) begin
          if (mode_len > avail) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else begin
            take = 1'b1;
          end
        end
      end

      M_REF: begin
        if (win_ok) begin
          if (ref_one_bit) begin
            if (avail == '0) begin
              fail                = 1'b1;
              fail_err[ERR_TRUNC] = 1'b1;
            end else begin
              take = 1'b1;
            end
          end else if (!ue.valid || ue_trunc) begin
            fail                                      = 1'b1;
            fail_err[ue_trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
          end else if (ue.value > 17'(ref_max)) begin
            fail                 = 1'b1;
            fail_err[ERR_SYNTAX] = 1'b1;
          end else begin
            take = 1'b1;
          end
        end
      end

      M_MVD: begin
        if (win_ok) begin
          if (!ue.valid || ue_trunc) begin
            fail                                      = 1'b1;
            fail_err[ue_trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
          end else if (se > 18'sd32767 || se < -18'sd32768) begin
            fail                 = 1'b1;
            fail_err[ERR_SYNTAX] = 1'b1;
          end else begin
            take = 1'b1;
          end
        end
      end

      M_PCM_ALIGN: begin
        if (win_ok) begin
          if (7'(pad) > avail) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else if (pad != '0 && (win[63:56] >> (4'd8 - 4'(pad))) != '0) begin
            fail                 = 1'b1;
            fail_err[ERR_SYNTAX] = 1'b1;
          end else begin
            take = (pad != '0);
          end
        end
      end

      M_PCM: begin
        if (pcm_step_ok && win_ok && !commit_pend_q) begin
          if (avail < 7'd32) begin
            fail                = 1'b1;
            fail_err[ERR_TRUNC] = 1'b1;
          end else begin
            take = 1'b1;
          end
        end
      end

      // The next block is offered as soon as its predecessor's coeff_token
      // is read. A failure can still come from an earlier block.
      M_RESID: begin
        rs_start = blk_coded && nb_ok && !commit_pend_q;
        if (rs_fail) begin
          fail     = 1'b1;
          fail_err = rs_fail_err;
        end else begin
          blk_advance = !blk_coded || rs_accept;
        end
      end

      M_END: begin
        if (rs_fail) begin
          fail     = 1'b1;
          fail_err = rs_fail_err;
        end
      end

      default: ;
    endcase
  end

  assign done = (state_q == M_END) && rs_parsed && !rs_fail;

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= M_IDLE;
    end else if (abort) begin
      state_q <= M_IDLE;
    end else begin
      case (state_q)
        M_IDLE: if (go) state_q <= M_TYPE;

        M_TYPE: begin
          if (take) begin
            if (mbt_dec.pcm) state_q <= M_PCM_ALIGN;
            else if (mbt_dec.i_nxn) state_q <= transform_8x8_mode ? M_T8_INTRA : M_INTRA_MODES;
            else if (mbt_dec.i16) state_q <= M_CHROMA_PRED;
            else if (mbt_dec.is8x8) state_q <= M_SUB_TYPE;
            else if (mbt_dec.direct16) state_q <= M_CBP;
            else if (ref_present(1'b0, 1'b0, mbt_dec.part, mbt_dec.pred, '0, multi_ref) != '0)
              state_q <= M_REF;
            else state_q <= M_MVD;
          end
        end

        M_T8_INTRA: if (take) state_q <= M_INTRA_MODES;

        M_INTRA_MODES: begin
          if (take && (rec_q.transform_8x8 || step_q == 3'd3)) state_q <= M_CHROMA_PRED;
        end

        M_CHROMA_PRED: if (take) state_q <= mbt_q.i16 ? M_QP : M_CBP;

        M_SUB_TYPE: begin
          if (take && step_q == 3'd3) begin
            if (ref_present(1'b1, mbt_q.ref0, mbt_q.part, mbt_q.pred, subs_now, multi_ref) != '0)
              state_q <= M_REF;
            else if (mvd_present(1'b1, mbt_q.part, mbt_q.pred, subs_now) != '0) state_q <= M_MVD;
            else state_q <= M_CBP;
          end
        end

        M_REF: begin
          if (take && (ref_mask_q & (ref_mask_q - 8'd1)) == '0) begin
            state_q <= (mvd_mask_q != '0) ? M_MVD : M_CBP;
          end
        end

        M_MVD: begin
          if ((mvd_mask_q == '0) ||
              (take && (mvd_y_q || mvd_pair) && (mvd_mask_q & (mvd_mask_q - 32'd1)) == '0)) begin
            state_q <= M_CBP;
          end
        end

        M_CBP: begin
          if (take) begin
            logic [5:0] cbp;
            cbp = mbt_q.i_nxn ? CBP_INTRA[ue.value[5:0]] : CBP_INTER[ue.value[5:0]];
            if (cbp[3:0] != '0 && transform_8x8_mode && !mbt_q.i_nxn && no_sub8x8_q &&
                (!mbt_q.direct16 || direct_8x8_inference))
              state_q <= M_T8_INTER;
            else if (cbp != '0) state_q <= M_QP;
            else state_q <= M_END;
          end
        end

        M_T8_INTER: if (take) state_q <= M_QP;

        M_QP: if (take) state_q <= M_RESID;

        M_RESID: if (blk_advance && blk_last) state_q <= M_END;

        M_PCM_ALIGN: if (win_ok) state_q <= M_PCM;

        M_PCM: if (pcm_finished) state_q <= M_END;

        M_END: if (retire) state_q <= M_IDLE;

        default: state_q <= M_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Macroblock record
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (go) begin
      field_q       <= go_field;
      rec_q         <= '0;
      rec_q.mb_addr <= go_mb_addr;
      mbt_q         <= '0;
      sub_q         <= '0;
      step_q        <= '0;
      mvd_y_q       <= 1'b0;
      chunks_q      <= '0;
      no_sub8x8_q   <= 1'b1;
    end

    if (state_q == M_TYPE && take) begin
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

    if ((state_q == M_T8_INTRA || state_q == M_T8_INTER) && take) rec_q.transform_8x8 <= bit0;

    if (state_q == M_INTRA_MODES && take) begin
      for (int k = 0; k < 4; k++) begin
        logic [3:0] blk;
        blk = rec_q.transform_8x8 ? 4'(4 * k) : {step_q[1:0], 2'(k)};
        rec_q.prev_intra_flag[blk] <= mode_flag[k];
        rec_q.rem_intra_mode[blk]  <= mode_flag[k] ? 3'd0 : mode_rem[k];
      end
      step_q <= step_q + 3'd1;
    end

    if (state_q == M_CHROMA_PRED && take) rec_q.chroma_mode <= ue.value[1:0];

    if (state_q == M_SUB_TYPE && take) begin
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

    if (state_q == M_REF && take) begin
      for (int q = 0; q < 4; q++) begin
        if (ref_quads[q]) begin
          rec_q.ref_idx[ref_pick[2]][q] <= ref_one_bit ? REF_IDX_W'(!bit0) : REF_IDX_W'(ue.value);
        end
      end
      ref_mask_q[ref_pick] <= 1'b0;
    end

    if (state_q == M_MVD && take) begin
      for (int b = 0; b < 16; b++) begin
        if (mvd_blocks[b]) rec_q.mvd[mvd_pick[4]][b][mvd_y_q] <= MV_W'(se);
        if (mvd_blocks[b] && mvd_pair) rec_q.mvd[mvd_pick[4]][b][1] <= se_pair;
      end
      mvd_y_q <= !mvd_y_q && !mvd_pair;
      if (mvd_y_q || mvd_pair) mvd_mask_q[mvd_pick] <= 1'b0;
    end

    if (state_q == M_CBP && take) begin
      rec_q.cbp <= mbt_q.i_nxn ? CBP_INTRA[ue.value[5:0]] : CBP_INTER[ue.value[5:0]];
    end

    if (state_q == M_QP && take) rec_q.qp_delta <= 7'(se);

    // Coefficient counts of the residual blocks
    if (state_q == M_RESID && rs_start && rs_accept && !rs_fail) begin
      case (blk_phase)
        B_LUMA_DC:   rec_q.cbf_dc[0] <= (rs_tc != '0);
        B_LUMA:      rec_q.total_coeff_luma[blk_idx] <= rs_tc;
        B_CHROMA_DC: rec_q.cbf_dc[1+32'(blk_idx[0])] <= (rs_tc != '0);
        default:     rec_q.total_coeff_chroma[blk_idx[2]][blk_idx[1:0]] <= rs_tc;
      endcase
    end
    if (state_q == M_RESID && rs_start && rs_accept && !rs_fail && rs_tc != '0) begin
      chunks_q[rs_chunk] <= 1'b1;
    end

    // I_PCM: every block counts as 16 coefficients
    if (state_q == M_PCM_ALIGN && win_ok) begin
      rec_q.total_coeff_luma   <= {16{5'd16}};
      rec_q.total_coeff_chroma <= {8{5'd16}};
      rec_q.cbf_luma           <= '1;
      rec_q.cbf_chroma_ac      <= '1;
      rec_q.cbf_dc             <= '1;
      rec_q.cbp                <= 6'h2f;
    end
  end

  // ==========================================================================
  // Residual blocks and I_PCM samples
  // ==========================================================================
  ids_cavlc_blkseq u_blkseq (
      .clk      (clk),
      .init     (state_q == M_QP && take),
      .advance  (blk_advance),
      .i16      (mbt_q.i16),
      .cbp      (rec_q.cbp),
      .tc_luma  (rec_q.total_coeff_luma),
      .tc_chroma(rec_q.total_coeff_chroma),
      .nb       (nb_counts),
      .phase    (blk_phase),
      .idx      (blk_idx),
      .coded    (blk_coded),
      .last     (blk_last),
      .nc       (rs_nc),
      .max_coeff(rs_max),
      .ac       (rs_ac),
      .chunk    (rs_chunk)
  );

  ids_cavlc_pcm u_pcm (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (go),
      .take    (state_q == M_PCM && take),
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
  // The record goes out once its last element is read and is held until its
  // chunks are written and committed, while the next macroblock is parsed.
  // The next macroblock's residual waits for the commit.
  logic        has_resid;
  chunk_mask_t commit_mask_q;
  logic        commit_pcm_q;

  assign has_resid   = mbt_q.pcm || (chunks_q != '0);
  assign commit      = commit_pend_q && rs_idle && !pcm_busy;
  assign commit_mask = commit_mask_q;
  assign commit_pcm  = commit_pcm_q;

  always_ff @(posedge clk) begin
    if (!rst_n) commit_pend_q <= 1'b0;
    else if (retire && has_resid) commit_pend_q <= 1'b1;
    else if (commit) commit_pend_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      commit_mask_q <= mbt_q.pcm ? chunk_mask_t'(27'h7f8ffff) : chunks_q;
      commit_pcm_q  <= mbt_q.pcm;
    end
  end

  // The discard waits until the chunk writes already placed have gone out
  assign discard   = discard_pend_q && !commit_pend_q && rs_idle && !pcm_busy;
  assign slot_busy = discard_pend_q || commit_pend_q || !rs_idle || pcm_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) discard_pend_q <= 1'b0;
    else if (abort) discard_pend_q <= 1'b1;
    else if (discard) discard_pend_q <= 1'b0;
  end

  // ==========================================================================
  // Record
  // ==========================================================================
  assign rec   = rec_q;
  assign field = field_q;
  assign resid = has_resid;
  assign pcm   = mbt_q.pcm;
  assign hold  = commit_pend_q;

endmodule
