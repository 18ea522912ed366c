// ============================================================================
// ids_cavlc_slice.sv : CAVLC slice_data loop, skip runs and slice end
// ============================================================================

module ids_cavlc_slice
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            pic_start,
    input logic [MB_X_W:0] width_mbs,
    input logic [MB_Y_W:0] height_mbs,

    // Slice control
    input  logic       slice_start,
    // Only the fields that steer the slice data loop are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  slice_hdr_t slice_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       pic_end,
    output logic       slice_done,
    output err_vec_t   slice_err,

    // Slice parameters
    output slice_type_e       slice_type,
    output logic        [4:0] num_ref_l0,
    output logic        [4:0] num_ref_l1,

    // Bit window
    input  logic       bit0,
    input  logic [6:0] avail,
    input  ue_t        ue,
    input  logic [5:0] ue_len,  // of legal codes only
    input  logic       win_ok,
    output logic       want,
    output logic [5:0] len,

    // Macroblock layer
    output logic                     mb_go,
    output logic     [MB_ADDR_W-1:0] mb_addr,
    output logic                     mb_field,
    output logic                     mb_retire,
    input  logic                     mb_done,
    input  logic                     mb_fail,
    input  err_vec_t                 mb_fail_err,
    input  logic                     mb_slot_busy,
    input  logic                     mb_hold,
    output logic                     fail,
    output logic                     rs_abort,
    input  logic                     rs_range,

    // Neighbour context requests
    output logic                 nb_go,
    output logic [MB_ADDR_W-1:0] nb_go_mb_addr,
    output logic                 nb_go_field,
    output logic                 nb_clear,
    input  logic                 nb_free,
    input  logic                 nb_ok,
    input  logic                 nb_pair_a_avail,
    input  logic                 nb_pair_a_field,
    input  logic                 nb_pair_b_avail,
    input  logic                 nb_pair_b_field,

    // Syntax record pushes
    input  logic                     syn_free,
    input  logic                     syn_busy,
    input  logic                     rec_fire,
    input  logic     [MB_ADDR_W-1:0] rec_addr,
    output logic                     push_skip,
    output logic     [MB_ADDR_W-1:0] skip_addr,
    output logic                     skip_field,
    output logic                     b_slice,
    output logic                     push_start,
    output logic                     push_end,
    output err_vec_t                 end_err,
    output logic     [  MB_ADDR_W:0] end_next_mb,
    output logic                     push_pic_end,

    output err_vec_t err
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_SLICE_START,
    S_LOOP,
    S_SKIP_RUN,
    S_SKIP,
    S_SKIP_INFER,
    S_MB_START,
    S_FIELD,
    S_MB,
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
  logic                        end_sent_q;
  logic        [         16:0] skip_left_q;
  logic                        pair_field_q;  // flag of the current MBAFF pair
  logic                        hold_q;  // skipped top macroblock awaiting its flag
  logic        [MB_ADDR_W-1:0] hold_addr_q;
  err_vec_t                    close_err_q;
  logic                        pic_end_q;
  logic                        nb_due_q;  // neighbour request deferred

  logic                        take;
  logic                        field_ready;
  logic                        ue_trunc;
  logic                        i_slice;
  logic                        mbaff;
  logic                        in_picture;
  logic                        skip_top;
  logic                        needs_field;
  logic                        mb_start_go;
  logic                        infer_take;
  logic                        push_held;
  logic                        skip_push;
  logic                        slice_fail;
  err_vec_t                    slice_fail_err;
  err_vec_t                    fail_err;

  assign ue_trunc    = (ue.len > avail);
  assign b_slice     = (slice_type_q == SLICE_B);
  assign i_slice     = (slice_type_q == SLICE_I);
  assign mbaff       = mbaff_q;
  assign in_picture  = (curr_q < pic_size_q);
  assign skip_top    = mbaff && !curr_q[0];
  assign needs_field = mbaff && (!curr_q[0] || hold_q);

  assign slice_type  = slice_type_q;
  assign num_ref_l0  = num_ref_l0_q;
  assign num_ref_l1  = num_ref_l1_q;

  // ==========================================================================
  // State machine
  // ==========================================================================
  always_comb begin
    take           = 1'b0;
    slice_fail     = 1'b0;
    slice_fail_err = '0;
    mb_retire      = 1'b0;
    skip_push      = 1'b0;
    push_held      = 1'b0;
    push_start     = 1'b0;
    push_end       = 1'b0;
    push_pic_end   = 1'b0;
    nb_go          = 1'b0;
    mb_start_go    = 1'b0;
    infer_take     = 1'b0;

    case (state_q)
      S_IDLE: push_pic_end = pic_end_q && syn_free && !slice_start;

      S_SLICE_START: push_start = syn_free;

      // A run of zero starts the macroblock in the same cycle
      S_SKIP_RUN: begin
        if (win_ok) begin
          if (!ue.valid || ue_trunc) begin
            slice_fail                                      = 1'b1;
            slice_fail_err[ue_trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
          end else begin
            take = 1'b1;
            if (bit0 && in_picture && nb_free) begin
              mb_start_go = 1'b1;
              nb_go       = !needs_field && !mb_hold;
            end
          end
        end
      end

      S_SKIP: begin
        if (skip_left_q != '0) begin
          if (!in_picture) begin
            slice_fail                   = 1'b1;
            slice_fail_err[ERR_MB_COUNT] = 1'b1;
          end else if (skip_top) begin
            nb_go = nb_free && !mb_hold;
          end else begin
            skip_push = syn_free;
          end
        end
      end

      S_SKIP_INFER: begin
        // A top skip whose bottom is skipped too goes out now; otherwise it
        // waits for the bottom's mb_field_decoding_flag.
        if (nb_ok) skip_push = syn_free && (skip_left_q != 17'd1);
        infer_take = nb_ok && (skip_push || skip_left_q == 17'd1);
      end

      S_MB_START: begin
        if (!in_picture) begin
          slice_fail                   = 1'b1;
          slice_fail_err[ERR_MB_COUNT] = 1'b1;
        end else if (nb_free) begin
          mb_start_go = 1'b1;
          nb_go       = !needs_field && !mb_hold;
        end
      end

      S_FIELD: begin
        if (win_ok) begin
          if (avail == '0) begin
            slice_fail                = 1'b1;
            slice_fail_err[ERR_TRUNC] = 1'b1;
          end else if (field_ready) begin
            take      = 1'b1;
            push_held = hold_q;
            nb_go     = 1'b1;
          end
        end
      end

      S_MB: begin
        nb_go     = nb_due_q && nb_free && !mb_hold;
        mb_retire = mb_done && syn_free;
      end

      S_CLOSE: begin
        if (!mb_slot_busy) begin
          if (hold_q) push_held = syn_free;
          else push_end = syn_free && nb_free && (close_err_q != '0) && !end_sent_q;
        end
      end

      default: ;
    endcase
  end

  // Window claim, from the state alone
  assign field_ready = (!hold_q || syn_free) && nb_free && !mb_hold;
  assign want        = (state_q == S_SKIP_RUN) || (state_q == S_FIELD && field_ready);
  assign len         = (state_q == S_FIELD) ? 6'd1 : ue_len;

  assign fail        = slice_fail || mb_fail;
  assign fail_err    = mb_fail ? mb_fail_err : slice_fail_err;
  assign rs_abort    = (state_q == S_CLOSE);

  // The macroblock layer starts with the pair flag read, or at once
  assign mb_go       = (mb_start_go && !needs_field) || (state_q == S_FIELD && take);
  assign mb_addr     = curr_q[MB_ADDR_W-1:0];
  assign mb_field    = (state_q == S_FIELD) ? bit0 : (mbaff && pair_field_q);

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
        // committed for macroblocks it would discard. A slice without any
        // reference is not parsed either, and ids_mbp conceals it.
        S_LOOP: begin
          if (((MB_ADDR_W + 1)'(slice_hdr.first_mb) < pic_next_q) || slice_hdr.no_reference)
            state_q <= S_CLOSE;
          else state_q <= i_slice ? S_MB_START : S_SKIP_RUN;
        end

        S_SKIP_RUN: begin
          if (take) begin
            if (!bit0) state_q <= S_SKIP;
            else if (mb_start_go) state_q <= needs_field ? S_FIELD : S_MB;
            else state_q <= S_MB_START;
          end
        end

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

        S_MB_START: if (mb_start_go) state_q <= needs_field ? S_FIELD : S_MB;

        S_FIELD: begin
          if (take) begin
            state_q <= S_MB;
            hold_q  <= 1'b0;
          end
        end

        // more_rbsp_data() right after the record when the window allows
        S_MB: begin
          if (mb_retire) begin
            if (!win_ok) state_q <= S_NEXT;
            else if (avail == '0) state_q <= S_CLOSE;
            else state_q <= i_slice ? S_MB_START : S_SKIP_RUN;
          end
        end

        S_NEXT: if (win_ok) state_q <= (avail == '0) ? S_CLOSE : i_slice ? S_MB_START : S_SKIP_RUN;

        // The slice closes once its last record has been taken, because
        // ids_bsr moves on to the next slice header at the close.
        S_CLOSE: begin
          if (!mb_slot_busy && !hold_q && nb_free && !syn_busy && (end_sent_q || close_err_q == '0))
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
  // A slice that is taken moves the position to its first macroblock even
  // if it fails there, because ids_mbp conceals up to that address. A later
  // slice that starts below it is then dropped here as it is in ids_mbp.
  logic take_start;
  assign take_start = (state_q == S_LOOP) && in_picture && (curr_q >= pic_next_q);

  always_ff @(posedge clk) begin
    if (!rst_n) pic_next_q <= '0;
    else if (pic_start) pic_next_q <= '0;
    else if (take_start) pic_next_q <= curr_q;
    else if (rec_fire) pic_next_q <= (MB_ADDR_W + 1)'(rec_addr) + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == S_DONE) end_sent_q <= 1'b0;
    else if (push_end) end_sent_q <= 1'b1;
  end

  // ==========================================================================
  // Slice and macroblock position
  // ==========================================================================
  // The pair flag inferred from the neighbouring pairs, left first
  logic infer_field;

  assign infer_field = nb_pair_a_avail ? nb_pair_a_field : nb_pair_b_avail && nb_pair_b_field;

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
    if (skip_push) begin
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
    if (state_q == S_FIELD && take) pair_field_q <= bit0;
    if ((state_q == S_NEXT || mb_retire) && win_ok && avail != '0) curr_q <= curr_q + 1'b1;
  end

  // ==========================================================================
  // Neighbour requests and skipped records
  // ==========================================================================
  // ids_mbp answers a request from the records it has taken, so a request
  // waits while the previous macroblock's record is held for its commit. The
  // macroblock layer parses the header meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n) nb_due_q <= 1'b0;
    else if (fail) nb_due_q <= 1'b0;
    else if (mb_start_go && !needs_field && mb_hold) nb_due_q <= 1'b1;
    else if (state_q == S_MB && nb_go) nb_due_q <= 1'b0;
  end

  assign nb_go_mb_addr = curr_q[MB_ADDR_W-1:0];
  assign nb_go_field   = (state_q == S_FIELD) ? bit0 : (mbaff && pair_field_q && state_q != S_SKIP);
  assign nb_clear      = (state_q == S_CLOSE) || mb_start_go;

  always_comb begin
    if (state_q == S_FIELD) skip_field = bit0;
    else if (state_q == S_SKIP_INFER) skip_field = infer_field;
    else skip_field = mbaff && pair_field_q;
  end

  assign push_skip   = skip_push || push_held;
  assign skip_addr   = push_held ? hold_addr_q : curr_q[MB_ADDR_W-1:0];
  assign end_err     = close_err_q;
  assign end_next_mb = curr_q;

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
