// ============================================================================
// ids_cabac_ctl.sv : slice and macroblock flow, records, I_PCM, errors
// ============================================================================

module ids_cabac_ctl
  import ids_pkg::*;
  import ids_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ids_pic_if.user  pic,
    ids_bits_if.ent  bits,
    ids_mbsyn_if.src syn,
    ids_nbctx_if.ent nb,

    // Engine bit use and initialization
    input  logic       eng_advance,
    input  logic [5:0] eng_advance_len,
    output logic       eng_init,
    input  logic       eng_init_done,
    output logic       go,
    output logic       abort,

    // Context initialization
    output logic       init_start,
    output logic [1:0] init_model,
    output logic [5:0] init_qp,
    input  logic       init_done,

    // Macroblock sequencer
    output logic                        mb_start,
    output logic        [MB_ADDR_W-1:0] mb_addr,
    output slice_type_e                 slice_type,
    output logic                        mbaff,
    output logic                        bottom,
    output logic                        top_skipped,
    output logic                        field,
    output logic        [          4:0] num_ref_l0_minus1,
    output logic        [          4:0] num_ref_l1_minus1,
    output logic                        qpd_prev_nz,
    output nb_ctx_t                     nb_ctx,
    input  logic                        field_dec,
    output logic                        resume,
    input  logic                        pcm_start,
    output logic                        pcm_done,
    input  logic                        mb_done,
    input  logic                        eos,
    input  mb_syntax_t                  rec,
    input  logic                        qpd_nz,
    input  logic                        res_start,

    // Residual record fields
    input logic [15:0]           cbf_luma,
    input logic [ 1:0][3:0]      cbf_chroma_ac,
    input logic [ 2:0]           cbf_dc,
    input logic [15:0][4:0]      total_luma,
    input logic [ 1:0][3:0][4:0] total_chroma,

    // Errors found by the sequencers
    input logic err_syntax,
    input logic err_range,

    // Residual buffer
    output logic                 pcm_valid,
    input  logic                 pcm_ready,
    output logic   [CHUNK_W-1:0] pcm_chunk,
    output chunk_t               pcm_data,
    output logic                 commit,
    output logic                 commit_pcm,
    output logic                 discard,
    input  logic                 coef_idle,
    input  logic                 coef_written,

    output err_vec_t err
);

  typedef enum logic [4:0] {
    C_IDLE,
    C_ALIGN,
    C_INIT,
    C_ENG,
    C_ENG_WAIT,
    C_SLICE_START,
    C_NB_REQ,
    C_NB_WAIT,
    C_MB_RUN,
    C_FIELD_TOP,  // send the held top record with the decoded field
    C_FIELD_REQ,  // ask for the neighbour context again
    C_FIELD_WAIT,
    C_PCM_ALIGN,
    C_PCM_READ,
    C_PCM_WRITE,
    C_PCM_ENG,
    C_PCM_ENG_WAIT,
    C_MB_END,
    C_SEND_TOP,
    C_SEND,
    C_ERR,
    C_SLICE_END,
    C_DONE,
    C_PIC_END
  } cstate_e;

  localparam int unsigned PCM_CHUNKS = 24;

  cstate_e                  state_q;
  slice_hdr_t               hdr_q;
  logic       [MB_ADDR_W:0] addr_q;
  logic       [MB_ADDR_W:0] pic_mbs_q;
  err_vec_t                 err_q;
  logic                     field_q;
  logic                     req_field_q;
  logic                     qpd_prev_q;
  logic                     top_held_q;
  mb_syntax_t               top_rec_q;
  logic                     res_used_q;
  logic                     pcm_mb_q;
  logic                     resid_q;
  logic                     closing_q;
  logic                     stop_read_q;
  logic                     drop_q;
  logic       [MB_ADDR_W:0] pic_next_q;
  nb_ctx_t                  nb_q;
  logic                     fatal;
  logic                     hold_top;
  logic                     end_ready;
  logic                     resid_now;
  err_vec_t                 fatal_vec;
  logic                     trunc;

  assign mbaff = hdr_q.mbaff_frame;
  assign bottom = mbaff && addr_q[0];
  assign slice_type = hdr_q.slice_type;
  assign num_ref_l0_minus1 = hdr_q.num_ref_idx_l0_minus1;
  assign num_ref_l1_minus1 = hdr_q.num_ref_idx_l1_minus1;
  assign mb_addr = addr_q[MB_ADDR_W-1:0];
  assign field = field_q;
  assign top_skipped = top_held_q;
  assign qpd_prev_nz = qpd_prev_q;
  assign nb_ctx = nb_q;
  assign init_model = (hdr_q.slice_type == SLICE_I) ? 2'd0 : hdr_q.cabac_init_idc + 2'd1;
  assign init_qp = hdr_q.slice_qp;

  always_ff @(posedge clk) begin
    if (!rst_n) pic_mbs_q <= '0;
    else pic_mbs_q <= (MB_ADDR_W + 1)'(pic.params.width_mbs * pic.params.height_mbs);
  end

  // ==========================================================================
  // First macroblock address after the last one decoded in the picture
  // ==========================================================================
  // A slice that is taken moves the position to its first macroblock even
  // if it fails there, because ids_mbp conceals up to that address. A later
  // slice that starts below it is then dropped here as it is in ids_mbp.
  logic behind;
  logic take_start;
  assign behind = {1'b0, bits.hdr.first_mb} < pic_next_q;
  assign take_start = (state_q == C_IDLE) && bits.start && !behind &&
      ({1'b0, bits.hdr.first_mb} < pic_mbs_q);

  always_ff @(posedge clk) begin
    if (!rst_n || pic.start) pic_next_q <= '0;
    else if (take_start) pic_next_q <= {1'b0, bits.hdr.first_mb};
    else if (syn.valid && syn.ready && (syn.kind == SYN_MB))
      pic_next_q <= (MB_ADDR_W + 1)'(syn.mb.mb_addr) + 1'b1;
  end

  // ==========================================================================
  // Bit window: own reads and the truncation check
  // ==========================================================================
  // A read may take the stop bit itself, because a standard code word ends
  // with it in the engine register; any bit after it is a truncation.
  logic       own_advance;
  logic [5:0] own_len;
  logic [5:0] advance_len;
  logic [5:0] align_len;

  // Own reads: alignment bits and I_PCM samples, only while the window is valid
  assign align_len = 6'(4'd8 - 4'(bits.byte_phase));
  always_comb begin
    own_advance = 1'b0;
    own_len     = align_len;
    if (bits.valid) begin
      unique case (state_q)
        C_ALIGN, C_PCM_ALIGN: own_advance = (bits.byte_phase != 3'd0);
        C_PCM_READ: begin
          own_advance = 1'b1;
          own_len     = 6'd32;
        end
        default:              ;
      endcase
    end
  end

  assign bits.advance = own_advance || eng_advance;
  assign bits.advance_len = own_advance ? own_len : eng_advance_len;
  assign advance_len = bits.advance_len;
  assign trunc = bits.advance && (bits.avail != 7'd64) &&
      ((7'(advance_len) > bits.avail + (stop_read_q ? 7'd0 : 7'd1)));

  always_ff @(posedge clk) begin
    if (!rst_n || bits.start) stop_read_q <= 1'b0;
    else if (bits.advance && (bits.avail != 7'd64) && (7'(advance_len) > bits.avail))
      stop_read_q <= 1'b1;
  end

  // ==========================================================================
  // Errors that close the slice
  // ==========================================================================
  logic in_mb;
  assign in_mb = (state_q == C_MB_RUN) || (state_q == C_PCM_ALIGN) || (state_q == C_PCM_READ) ||
      (state_q == C_PCM_WRITE) || (state_q == C_PCM_ENG) || (state_q == C_PCM_ENG_WAIT) ||
      (state_q == C_FIELD_TOP) || (state_q == C_FIELD_REQ) || (state_q == C_FIELD_WAIT);

  always_comb begin
    fatal_vec = '0;
    if (trunc) fatal_vec[ERR_TRUNC] = 1'b1;
    if (err_syntax && (state_q == C_MB_RUN)) fatal_vec[ERR_SYNTAX] = 1'b1;
    fatal = in_mb && (fatal_vec != '0);
  end

  // Registered, so that a read past the end does not gate its own request
  logic abort_q;
  assign abort = abort_q;

  // The engine reads its nine bits in the one cycle that leaves C_ENG
  assign eng_init = ((state_q == C_ENG) || (state_q == C_PCM_ENG)) && bits.valid;

  // ==========================================================================
  // I_PCM samples, four a cycle
  // ==========================================================================
  logic   [4:0] pcm_count_q;
  logic   [1:0] pcm_word_q;
  chunk_t       pcm_data_q;

  assign pcm_valid = (state_q == C_PCM_WRITE);
  assign pcm_chunk = (pcm_count_q < 5'd16) ? CHUNK_W'(pcm_count_q) :
      CHUNK_W'(pcm_count_q + 5'(CHUNK_CB_AC0 - 16));
  assign pcm_data = pcm_data_q;

  // ==========================================================================
  // Record sent for a macroblock
  // ==========================================================================
  mb_syntax_t full_rec;

  always_comb begin
    full_rec = rec;
    full_rec.field = field_q;
    full_rec.resid = (state_q == C_MB_END) ? resid_now : resid_q;
    if (pcm_mb_q) begin
      full_rec.cbf_luma           = '1;
      full_rec.cbf_chroma_ac      = '1;
      full_rec.cbf_dc             = '1;
      full_rec.total_coeff_luma   = {16{5'd16}};
      full_rec.total_coeff_chroma = {8{5'd16}};
    end else if (res_used_q) begin
      full_rec.cbf_luma           = cbf_luma;
      full_rec.cbf_chroma_ac      = cbf_chroma_ac;
      full_rec.cbf_dc             = cbf_dc;
      full_rec.total_coeff_luma   = total_luma;
      full_rec.total_coeff_chroma = total_chroma;
    end
  end

  // Inferred field flag of a pair: the left pair, else the pair above
  logic inferred_field;
  assign inferred_field = nb.rsp.pair_a_avail ? nb.rsp.pair_a_field :
      (nb.rsp.pair_b_avail ? nb.rsp.pair_b_field : 1'b0);

  // end_of_slice_flag = 1 must leave no whole byte of slice data unread
  logic end_ok;
  assign end_ok = bits.avail <= 7'(3'd7 - bits.byte_phase);

  // The macroblock starts in the cycle after its neighbour context arrives,
  // from the registered copy, to keep the input port off the request logic.
  logic start_q;
  assign mb_start = start_q;

  // A complete macroblock commits its slot and offers its record in one
  // cycle. A skipped top macroblock of an MBAFF pair is held instead.
  assign end_ready = (state_q == C_MB_END) && coef_idle && (!eos || (bits.valid && end_ok));
  assign hold_top = mbaff && !addr_q[0] &&
      ((rec.mb_class == MBC_P_SKIP) || (rec.mb_class == MBC_B_SKIP));
  assign resid_now = coef_written || pcm_mb_q;
  assign commit = end_ready && !hold_top && resid_now;
  assign commit_pcm = pcm_mb_q;


  // ==========================================================================
  // Sequence
  // ==========================================================================
  assign go = (state_q == C_MB_RUN);
  assign nb.req_valid = (state_q == C_NB_REQ) || (state_q == C_FIELD_REQ);
  assign nb.req_mb_addr = addr_q[MB_ADDR_W-1:0];
  assign nb.req_field = req_field_q;

  always_comb begin
    syn.valid   = 1'b0;
    syn.kind    = SYN_MB;
    syn.mb      = full_rec;
    syn.hdr     = hdr_q;
    syn.err     = err_q;
    syn.next_mb = addr_q;
    unique case (state_q)
      C_SLICE_START: begin
        syn.valid = 1'b1;
        syn.kind  = SYN_SLICE_START;
      end
      C_FIELD_TOP, C_SEND_TOP: begin
        syn.valid = 1'b1;
        syn.mb    = top_rec_q;
      end
      C_SEND:   syn.valid = 1'b1;
      C_MB_END: syn.valid = end_ready && !hold_top && !top_held_q;
      C_SLICE_END: begin
        syn.valid = 1'b1;
        syn.kind  = SYN_SLICE_END;
      end
      C_PIC_END: begin
        syn.valid = 1'b1;
        syn.kind  = SYN_PIC_END;
      end
      default:  ;
    endcase
  end

  // After a macroblock record: end of slice, count check, or the next address
  cstate_e after_state;
  logic    after_count_err;

  always_comb begin
    after_count_err = 1'b0;
    if (eos) after_state = C_DONE;
    else if (addr_q + 1'b1 >= pic_mbs_q) begin
      after_state     = C_SLICE_END;
      after_count_err = 1'b1;
    end else after_state = C_NB_REQ;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= C_IDLE;
      hdr_q         <= '0;
      addr_q        <= '0;
      err_q         <= '0;
      field_q       <= 1'b0;
      req_field_q   <= 1'b0;
      qpd_prev_q    <= 1'b0;
      top_held_q    <= 1'b0;
      top_rec_q     <= '0;
      res_used_q    <= 1'b0;
      pcm_mb_q      <= 1'b0;
      resid_q       <= 1'b0;
      closing_q     <= 1'b0;
      drop_q        <= 1'b0;
      nb_q          <= '0;
      pcm_count_q   <= '0;
      pcm_word_q    <= '0;
      pcm_data_q    <= '0;
      abort_q       <= 1'b0;
      init_start    <= 1'b0;
      start_q       <= 1'b0;
      resume        <= 1'b0;
      pcm_done      <= 1'b0;
      discard       <= 1'b0;
      bits.done     <= 1'b0;
      bits.done_err <= '0;
      err           <= '0;
    end else begin
      init_start <= 1'b0;
      start_q    <= 1'b0;
      resume     <= 1'b0;
      pcm_done   <= 1'b0;
      discard    <= 1'b0;
      bits.done  <= 1'b0;
      err        <= '0;
      if (res_start) res_used_q <= 1'b1;
      if (err_range) err_q[ERR_RANGE] <= 1'b1;
      if (trunc && !in_mb) err_q[ERR_TRUNC] <= 1'b1;

      abort_q <= fatal;
      if (fatal) begin
        err_q   <= err_q | fatal_vec;
        state_q <= C_ERR;
      end else begin
        unique case (state_q)
          C_IDLE: begin
            if (bits.start) begin
              hdr_q      <= bits.hdr;
              addr_q     <= {1'b0, bits.hdr.first_mb};
              err_q      <= '0;
              qpd_prev_q <= 1'b0;
              top_held_q <= 1'b0;
              field_q    <= 1'b0;
              closing_q  <= 1'b0;
              // A slice that starts at or before a macroblock already decoded
              // is not parsed. ids_mbp drops and flags it, and residual slots
              // committed for it would never be read. A slice without any
              // reference is not parsed either, and ids_mbp conceals it.
              drop_q     <= behind || bits.hdr.no_reference;
              state_q    <= (behind || bits.hdr.no_reference) ? C_SLICE_START : C_ALIGN;
            end else if (bits.pic_end) begin
              state_q <= C_PIC_END;
            end
          end

          // cabac_alignment_one_bit
          C_ALIGN: begin
            if (bits.valid) begin
              init_start <= 1'b1;
              state_q    <= C_INIT;
            end
          end
          C_INIT: if (init_done) state_q <= C_ENG;
          C_ENG: if (bits.valid) state_q <= C_ENG_WAIT;
          C_ENG_WAIT: if (eng_init_done) state_q <= C_SLICE_START;
          C_SLICE_START: begin
            if (syn.ready) begin
              if (drop_q) begin
                state_q <= C_DONE;
              end else if (addr_q >= pic_mbs_q) begin
                err_q[ERR_MB_COUNT] <= 1'b1;
                state_q             <= C_SLICE_END;
              end else if (err_q[ERR_TRUNC]) begin
                state_q <= C_SLICE_END;
              end else begin
                req_field_q <= field_q;
                state_q     <= C_NB_REQ;
              end
            end
          end

          // Neighbour context. The top macroblock of a pair starts with the
          // inferred field flag.
          C_NB_REQ: if (nb.req_ready) state_q <= C_NB_WAIT;
          C_NB_WAIT: begin
            if (nb.rsp_valid) begin
              nb_q <= nb.rsp;
              if (mbaff && !addr_q[0] && (inferred_field != req_field_q)) begin
                req_field_q <= inferred_field;
                state_q     <= C_NB_REQ;
              end else begin
                field_q    <= req_field_q;
                res_used_q <= 1'b0;
                pcm_mb_q   <= 1'b0;
                start_q    <= 1'b1;
                state_q    <= C_MB_RUN;
              end
            end
          end

          C_MB_RUN: begin
            if (field_dec) begin
              field_q <= rec.field;
              if (top_held_q) begin
                top_rec_q.field <= rec.field;
                state_q         <= C_FIELD_TOP;
              end else if (rec.field != req_field_q) begin
                req_field_q <= rec.field;
                state_q     <= C_FIELD_REQ;
              end else begin
                resume <= 1'b1;
              end
            end else if (pcm_start) begin
              pcm_mb_q <= 1'b1;
              state_q  <= C_PCM_ALIGN;
            end else if (mb_done) begin
              state_q <= C_MB_END;
            end
          end

          // MBAFF: decoded field flag after a skipped top macroblock
          C_FIELD_TOP: begin
            if (syn.ready) begin
              top_held_q <= 1'b0;
              if (field_q != req_field_q) begin
                req_field_q <= field_q;
                state_q     <= C_FIELD_REQ;
              end else begin
                resume  <= 1'b1;
                state_q <= C_MB_RUN;
              end
            end
          end
          C_FIELD_REQ: if (nb.req_ready) state_q <= C_FIELD_WAIT;
          C_FIELD_WAIT: begin
            if (nb.rsp_valid) begin
              nb_q    <= nb.rsp;
              resume  <= 1'b1;
              state_q <= C_MB_RUN;
            end
          end

          // I_PCM: pcm_alignment_zero_bit, 384 samples, engine restart
          C_PCM_ALIGN: begin
            if (bits.valid) begin
              pcm_count_q <= '0;
              pcm_word_q  <= '0;
              state_q     <= C_PCM_READ;
            end
          end
          C_PCM_READ: begin
            if (bits.valid) begin
              for (int i = 0; i < 4; i++) begin
                pcm_data_q[{pcm_word_q, 2'(i)}] <= {8'd0, bits.window[63-8*i-:8]};
              end
              pcm_word_q <= pcm_word_q + 2'd1;
              if (pcm_word_q == 2'd3) state_q <= C_PCM_WRITE;
            end
          end
          C_PCM_WRITE: begin
            if (pcm_ready) begin
              pcm_count_q <= pcm_count_q + 5'd1;
              state_q     <= (pcm_count_q == 5'(PCM_CHUNKS - 1)) ? C_PCM_ENG : C_PCM_READ;
            end
          end
          C_PCM_ENG: if (bits.valid) state_q <= C_PCM_ENG_WAIT;
          C_PCM_ENG_WAIT: begin
            if (eng_init_done) begin
              pcm_done <= 1'b1;
              state_q  <= C_MB_RUN;
            end
          end

          // Macroblock complete: end_of_slice_flag check, commit, record
          C_MB_END: begin
            if (eos && bits.valid && !end_ok) begin
              // The abort also restarts the level buffer order, as the
              // discard does in ids_cabac_coef.
              err_q[ERR_CABAC_TERM] <= 1'b1;
              abort_q               <= 1'b1;
              state_q               <= C_ERR;
            end else if (end_ready) begin
              qpd_prev_q <= qpd_nz;
              resid_q    <= resid_now;
              if (hold_top) begin
                top_held_q <= 1'b1;
                top_rec_q  <= full_rec;
                addr_q     <= addr_q + 1'b1;
                state_q    <= C_NB_REQ;
              end else if (top_held_q || !syn.ready) begin
                state_q <= top_held_q ? C_SEND_TOP : C_SEND;
              end else begin
                state_q     <= after_state;
                addr_q      <= eos ? addr_q : addr_q + 1'b1;
                req_field_q <= field_q;
                if (after_count_err) err_q[ERR_MB_COUNT] <= 1'b1;
              end
            end
          end
          C_SEND_TOP: begin
            if (syn.ready) begin
              top_held_q <= 1'b0;
              state_q    <= closing_q ? C_SLICE_END : C_SEND;
            end
          end
          C_SEND: begin
            if (syn.ready) begin
              state_q     <= after_state;
              addr_q      <= eos ? addr_q : addr_q + 1'b1;
              req_field_q <= field_q;
              if (after_count_err) err_q[ERR_MB_COUNT] <= 1'b1;
            end
          end

          // Errors: chunks already requested are written before the slot is
          // dropped. A bin response in flight at the abort may still end a
          // block in the abort cycle, so coef_idle is trusted only after it.
          // A skipped top macroblock still held keeps the pair's inferred
          // field and is sent ahead of the slice end.
          C_ERR: begin
            if (coef_idle && !abort_q) begin
              discard   <= 1'b1;
              closing_q <= 1'b1;
              state_q   <= top_held_q ? C_SEND_TOP : C_SLICE_END;
            end
          end
          C_SLICE_END: if (syn.ready) state_q <= C_DONE;
          C_DONE: begin
            bits.done     <= 1'b1;
            bits.done_err <= err_q;
            err           <= err_q;
            state_q       <= C_IDLE;
          end
          C_PIC_END:   if (syn.ready) state_q <= C_IDLE;
          default:     state_q <= C_IDLE;
        endcase
      end
    end
  end


endmodule
