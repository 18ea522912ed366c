// ============================================================================
// ids_cabac_mb.sv : macroblock-layer binarization and context selection
// ============================================================================

// One bin a request. The state names the next bin; the states after both
// values of the bin in flight and their requests are registered, and the
// response selects one. Syntax values are written into the record from the
// bins when the response arrives.
module ids_cabac_mb
  import ids_pkg::*;
  import ids_cabac_pkg::*;
  import ids_cabac_mb_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Macroblock to parse and its context, stable until mb_done
    input logic                        start,
    input logic        [MB_ADDR_W-1:0] mb_addr,
    input slice_type_e                 slice_type,
    input logic                        mbaff,
    input logic                        bottom,
    input logic                        top_skipped,
    input logic                        field,
    input logic        [          4:0] num_ref_l0_minus1,
    input logic        [          4:0] num_ref_l1_minus1,
    input logic                        transform_8x8_mode,
    input logic                        direct_8x8_inference,
    input logic                        qpd_prev_nz,
    input nb_ctx_t                     nb,

    // Steps handled elsewhere
    output logic field_dec,
    input  logic resume,
    output logic res_start,
    input  logic res_done,
    output logic pcm_start,
    input  logic pcm_done,
    output logic mb_done,
    output logic eos,

    // Record
    output mb_syntax_t rec,
    output logic       qpd_nz,

    // Engine request
    input  logic       go,
    output logic       fire,
    output logic       hold,
    output req_t       cur,
    output req_t [3:0] next,

    // Engine response
    input logic rsp_valid,
    input logic rsp_bin1,
    input logic rsp_bin2,
    input logic rsp_two,

    output logic err_syntax
);

  // ==========================================================================
  // Candidate registers
  // ==========================================================================
  mstate_t [3:0] cand_s_q;
  req_t    [3:0] cand_r_q;
  mstate_t       hold_s_q;
  req_t          hold_r_q;
  logic          pend_q;
  mstate_t       s_cur;
  mstate_t       fired_q;
  mstate_t [1:0] fired_mid_q;

  logic    [1:0] outcome;

  assign outcome = {rsp_two && rsp_bin2, rsp_bin1};
  assign s_cur   = pend_q ? cand_s_q[outcome] : hold_s_q;
  assign cur     = pend_q ? cand_r_q[outcome] : hold_r_q;

  // ==========================================================================
  // Record, updated from the bins
  // ==========================================================================
  mb_syntax_t                       rec_d;
  logic       [1:0][15:0][1:0][6:0] abs_d;
  logic                             is_p;
  logic                             is_b;

  assign is_p = (slice_type == SLICE_P);
  assign is_b = (slice_type == SLICE_B);

  ids_cabac_mbrec u_rec (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .start            (start),
      .mb_addr          (mb_addr),
      .field            (field),
      .slice_type       (slice_type),
      .mbaff            (mbaff),
      .num_ref_l0_minus1(num_ref_l0_minus1),
      .num_ref_l1_minus1(num_ref_l1_minus1),
      .update           (pend_q && rsp_valid),
      .fired            (fired_q),
      .rsp_bin1         (rsp_bin1),
      .update2          (pend_q && rsp_valid && rsp_two),
      .fired2           (fired_mid_q[rsp_bin1]),
      .rsp_bin2         (rsp_bin2),
      .rec_d            (rec_d),
      .abs_d            (abs_d),
      .eos_d            (eos),
      .qpd_nz_d         (qpd_nz),
      .field_dec        (field_dec),
      .res_start        (res_start),
      .pcm_start        (pcm_start),
      .err_syntax       (err_syntax)
  );

  // ==========================================================================
  // Partitions that carry ref_idx and mvd
  // ==========================================================================
  logic [ 7:0] need_ref;
  logic [31:0] need_mvd;
  logic        t8_allowed;

  always_comb begin
    logic       is8x8;
    logic       direct16;
    logic [1:0] pred;
    logic [1:0] num_parts;
    logic       present;
    pred = '0;
    is8x8 = (rec_d.mb_class == MBC_INTER) && (rec_d.part == PART_8X8);
    direct16 = (rec_d.mb_class == MBC_INTER) && (rec_d.part == PART_16X16) &&
        (rec_d.part_pred[0] == PRED_DIRECT);
    num_parts = (rec_d.part == PART_16X16) ? 2'd1 : 2'd2;
    need_ref = '0;
    need_mvd = '0;
    for (int l = 0; l < 2; l++) begin
      present = ((l == 0) ? (num_ref_l0_minus1 != 5'd0) : (num_ref_l1_minus1 != 5'd0)) ||
          (mbaff && rec_d.field);
      for (int p = 0; p < 4; p++) begin
        if (is8x8) begin
          pred = rec_d.part_pred[p];
          if ((pred != PRED_DIRECT) && uses_list(pred, 1'(l))) begin
            need_ref[l*4+p] = present;
            for (int s = 0; s < 4; s++) begin
              need_mvd[l*16+p*4+s] = (3'(s) < sub_count(rec_d.sub_part[p]));
            end
          end
        end else if ((rec_d.mb_class == MBC_INTER) && !direct16 && (2'(p) < num_parts)) begin
          pred = rec_d.part_pred[(p==0)?0 : ((rec_d.part==PART_16X8)?2 : 1)];
          if (uses_list(pred, 1'(l))) begin
            need_ref[l*4+p]    = present;
            need_mvd[l*16+p*4] = 1'b1;
          end
        end
      end
    end
  end

  // transform_size_8x8_flag of an inter macroblock, clause 7.3.5
  always_comb begin
    logic small_part;
    small_part = 1'b0;
    if ((rec_d.mb_class == MBC_INTER) && (rec_d.part == PART_8X8)) begin
      for (int p = 0; p < 4; p++) begin
        if (rec_d.part_pred[p] == PRED_DIRECT) small_part |= !direct_8x8_inference;
        else small_part |= (rec_d.sub_part[p] != SUB_8X8);
      end
    end
    if ((rec_d.mb_class == MBC_INTER) && (rec_d.part == PART_16X16) &&
        (rec_d.part_pred[0] == PRED_DIRECT))
      small_part = !direct_8x8_inference;
    t8_allowed = transform_8x8_mode && !small_part;
  end

  // ==========================================================================
  // Element order
  // ==========================================================================
  logic need_field;
  assign need_field = mbaff && (!bottom || top_skipped);

  function automatic mstate_t type_first();
    if (is_p) return goto(M_TP0);
    if (is_b) return goto(M_TB0);
    return goto(M_TI0);
  endfunction

  function automatic mstate_t layer_end();
    return goto((mbaff && !bottom) ? M_DONE : M_EOS);
  endfunction

  // Next partition with a ref_idx after slot `from` (8 = before the first)
  function automatic mstate_t next_ref(input logic [3:0] from);
    mstate_t n;
    logic    found;
    n     = goto(M_REF);
    found = 1'b0;
    for (int i = 0; i < 8; i++) begin
      if (!found && need_ref[i] && ((from == 4'd8) || (4'(i) > from))) begin
        found  = 1'b1;
        n.lst  = 1'(i / 4);
        n.part = 2'(i % 4);
      end
    end
    if (!found) n = next_mvd(6'd32);
    return n;
  endfunction

  // Next mvd after slot `from` (32 = before the first)
  function automatic mstate_t next_mvd(input logic [5:0] from);
    mstate_t n;
    logic    found;
    n     = goto(M_MVD);
    found = 1'b0;
    for (int i = 0; i < 32; i++) begin
      if (!found && need_mvd[i] && ((from == 6'd32) || (6'(i) > from))) begin
        found  = 1'b1;
        n.lst  = 1'(i / 16);
        n.part = 2'((i / 4) % 4);
        n.sub  = 2'(i % 4);
      end
    end
    if (!found) n = goto(M_CBP);
    return n;
  endfunction

  function automatic mstate_t mvd_done(input mstate_t s);
    mstate_t n;
    if (!s.comp) begin
      n       = s;
      n.phase = M_MVD;
      n.comp  = 1'b1;
      n.cnt   = '0;
      n.val   = '0;
      n.k     = '0;
      return n;
    end
    return next_mvd(6'({s.lst, s.part, s.sub}));
  endfunction

  function automatic mstate_t after_chroma();
    return goto((rec_d.mb_class == MBC_I_16X16) ? M_QPD : M_CBP);
  endfunction

  function automatic mstate_t after_cbp(input logic [3:0] luma, input logic [1:0] chroma);
    mstate_t n;
    if ((rec_d.mb_class == MBC_INTER) && (luma != 4'd0) && t8_allowed) n = goto(M_T8P);
    else if ((luma != 4'd0) || (chroma != 2'd0)) n = goto(M_QPD);
    else n = layer_end();
    return n;
  endfunction

  function automatic mstate_t after_sub(input logic [1:0] part);
    mstate_t n;
    if (part == 2'd3) return goto(M_PRED0);
    n      = goto(is_b ? M_SB0 : M_SP0);
    n.part = part + 2'd1;
    return n;
  endfunction

  function automatic mstate_t i_type(input logic sfx);
    mstate_t n;
    n     = goto(M_TI0);
    n.sfx = sfx;
    return n;
  endfunction

  // ==========================================================================
  // One bin of progress
  // ==========================================================================
  function automatic mstate_t step(input mstate_t s, input logic b);
    mstate_t    n;
    logic [3:0] bits;
    n    = s;
    bits = {s.val[2:0], b};
    unique case (s.phase)
      M_IDLE, M_DONE: begin
        if (start) n = !is_p && !is_b ? (need_field ? goto(M_FIELD) : type_first()) : goto(M_SKIP);
      end
      M_SKIP: begin
        if (b) n = layer_end();
        else n = need_field ? goto(M_FIELD) : type_first();
      end
      M_FIELD: n = goto(M_FWAIT);
      M_FWAIT: if (resume) n = type_first();

      // I macroblock types
      M_TI0: begin
        if (!b) n = goto(transform_8x8_mode ? M_T8I : M_IPF);
        else n.phase = M_TIT;
      end
      M_TIT:  n.phase = b ? M_PCM : M_TIL;
      M_TIL: begin
        n.val[0] = b;
        n.phase  = M_TIC0;
      end
      M_TIC0: begin
        n.val[2:1] = {1'b0, b};
        n.phase    = b ? M_TIC1 : M_TIP0;
      end
      M_TIC1: begin
        n.val[2:1] = b ? 2'd2 : 2'd1;
        n.phase    = M_TIP0;
      end
      M_TIP0: begin
        n.val[4] = b;
        n.phase  = M_TIP1;
      end
      M_TIP1: n = goto(M_CHR0);

      // P and B macroblock types
      M_TP0:  n = b ? i_type(1'b1) : goto(M_TP1);
      M_TP1: begin
        n.val[0] = b;
        n.phase  = M_TP2;
      end
      M_TP2:  n = (!s.val[0] && b) ? goto(M_SP0) : goto(M_PRED0);
      M_TB0:  n = b ? goto(M_TB1) : goto(M_CBP);
      M_TB1:  n = b ? goto(M_TBB) : goto(M_TB2S);
      M_TB2S: n = goto(M_PRED0);
      M_TBB: begin
        n.val = {s.val[14:0], b};
        n.cnt = s.cnt + 6'd1;
        if (s.cnt == 6'd3) begin
          if (bits == 4'd13) n = i_type(1'b1);
          else if (bits == 4'd15) n = goto(M_SB0);
          else if (bits[3] && (bits != 4'd14)) n.phase = M_TBX;
          else n = goto(M_PRED0);
        end
      end
      M_TBX:  n = goto(M_PRED0);

      // Sub-macroblock types
      M_SP0: n = b ? after_sub(s.part) : goto_part(M_SP1, s.part);
      M_SP1: n = b ? goto_part(M_SP2, s.part) : after_sub(s.part);
      M_SP2: n = after_sub(s.part);
      M_SB0: n = b ? goto_part(M_SB1, s.part) : after_sub(s.part);
      M_SB1: n = goto_part(b ? M_SB2 : M_SBL, s.part);
      M_SBL: n = after_sub(s.part);
      M_SB2: begin
        n     = goto_part(b ? M_SB3 : M_SB5, s.part);
        n.val = b ? 16'd0 : 16'd3;
      end
      M_SB3: begin
        n     = goto_part(b ? M_SB4 : M_SB5, s.part);
        n.val = 16'd7;
      end
      M_SB4: n = after_sub(s.part);
      M_SB5: begin
        n.val   = s.val + (b ? 16'd2 : 16'd0);
        n.phase = M_SB6;
      end
      M_SB6: n = after_sub(s.part);

      // Motion
      M_PRED0: n = next_ref(4'd8);
      M_REF: begin
        if (b) n.cnt = (s.cnt == 6'd63) ? s.cnt : s.cnt + 6'd1;
        else n = next_ref({1'b0, s.lst, s.part});
      end
      M_MVD: begin
        if (!b) begin
          if (s.cnt == 6'd0) n = mvd_done(s);
          else begin
            n.phase = M_MSGN;
            n.val   = 16'(s.cnt);
          end
        end else if (s.cnt == 6'd8) begin
          n.phase = M_MSU;
          n.val   = 16'd9;
          n.k     = 5'd3;
        end else n.cnt = s.cnt + 6'd1;
      end
      M_MSU: begin
        if (b) begin
          n.val = s.val + (16'd1 << s.k);
          n.k   = (s.k == 5'd31) ? s.k : s.k + 5'd1;
        end else n.phase = (s.k == 5'd0) ? M_MSGN : M_MSB;
      end
      M_MSB: begin
        n.val = s.val + (b ? (16'd1 << (s.k - 5'd1)) : 16'd0);
        n.k   = s.k - 5'd1;
        if (s.k == 5'd1) n.phase = M_MSGN;
      end
      M_MSGN:  n = mvd_done(s);

      // Intra prediction modes
      M_T8I:  n = goto(M_IPF);
      M_IPF: begin
        if (b) n = ipred_next(s.blk, rec_d.transform_8x8);
        else begin
          n.phase = M_IPR;
          n.cnt   = '0;
          n.val   = '0;
        end
      end
      M_IPR: begin
        if (s.cnt == 6'd2) n = ipred_next(s.blk, rec_d.transform_8x8);
        else begin
          n.val[4'(s.cnt[1:0])] = b;
          n.cnt                 = s.cnt + 6'd1;
        end
      end
      M_CHR0: n = b ? goto(M_CHR1) : after_chroma();
      M_CHR1: n = b ? goto(M_CHR2) : after_chroma();
      M_CHR2: n = after_chroma();

      // Coded block pattern, transform size and QP
      M_CBP: begin
        n.val[4'(s.cnt[1:0])] = b;
        if (s.cnt == 6'd3) n.phase = M_CBPC0;
        else n.cnt = s.cnt + 6'd1;
      end
      M_CBPC0: begin
        if (b) n.phase = M_CBPC1;
        else n = after_cbp(s.val[3:0], 2'd0);
      end
      M_CBPC1: n = after_cbp(s.val[3:0], b ? 2'd2 : 2'd1);
      M_T8P:   n = goto(M_QPD);
      M_QPD: begin
        if (b) n.cnt = (s.cnt == 6'd63) ? s.cnt : s.cnt + 6'd1;
        else n = goto(M_RESID);
      end
      M_RESID: if (res_done && !res_start) n = layer_end();
      M_PCM:   if (pcm_done) n = layer_end();
      M_EOS:   n = goto(M_DONE);
      default: n = s;
    endcase
    return n;
  endfunction

  function automatic mstate_t goto_part(input mphase_e phase, input logic [1:0] part);
    mstate_t n;
    n      = goto(phase);
    n.part = part;
    return n;
  endfunction

  // ==========================================================================
  // Next candidates
  // ==========================================================================
  mstate_t [1:0] s_bin1;
  mstate_t [3:0] s_next;
  logic    [1:0] two;

  assign two = {cur.bin2_if1.valid, cur.bin2_if0.valid};

  always_comb begin
    s_bin1[0] = step(s_cur, 1'b0);
    s_bin1[1] = step(s_cur, 1'b1);
    for (int o = 0; o < 4; o++) begin
      s_next[o] = two[o[0]] ? step_ipred(s_bin1[o[0]], o[1], rec_d.transform_8x8) : s_bin1[o[0]];
    end
  end

  ids_cabac_mbctx #(
      .SMALL(SMALL)
  ) u_ctx (
      .is_b       (is_b),
      .qpd_prev_nz(qpd_prev_nz),
      .nb         (nb),
      .rec_d      (rec_d),
      .abs_d      (abs_d),
      .s_cur      (s_cur),
      .two        (two),
      .s_bin1     (s_bin1),
      .s_next     (s_next),
      .next       (next)
  );

  assign fire = cur.bin1.valid && go && !abort;
  assign hold = cur.bin1.valid;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      pend_q   <= 1'b0;
      hold_s_q <= '0;
      hold_r_q <= '0;
      cand_s_q <= '0;
      cand_r_q <= '0;
    end else if (fire) begin
      pend_q   <= 1'b1;
      cand_s_q <= s_next;
      cand_r_q <= next;
    end else begin
      pend_q <= 1'b0;
      if (hold) begin
        hold_s_q <= s_cur;
        hold_r_q <= cur;
      end else begin
        hold_s_q <= s_next[0];
        hold_r_q <= next[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      fired_q     <= s_cur;
      fired_mid_q <= s_bin1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  logic done_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) done_seen_q <= 1'b0;
    else if (mb_done) done_seen_q <= 1'b1;
  end

  assign mb_done = (s_cur.phase == M_DONE) && !done_seen_q && !start;
  assign rec     = rec_d;

endmodule
