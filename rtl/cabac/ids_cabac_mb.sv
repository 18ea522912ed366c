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
    // The record also serves the residual sequencer and the CAVLC decoder
    /* verilator lint_off UNUSEDSIGNAL */
    input nb_ctx_t                     nb,
    /* verilator lint_on UNUSEDSIGNAL */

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

  function automatic mstate_t goto(input mphase_e phase);
    mstate_t n;
    n       = '0;
    n.phase = phase;
    return n;
  endfunction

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

  function automatic mstate_t ipred_next(input logic [3:0] from);
    mstate_t    n;
    logic [4:0] blk;
    blk = {1'b0, from} + (rec_d.transform_8x8 ? 5'd4 : 5'd1);
    if (blk[4]) return goto(M_CHR0);
    n     = goto(M_IPF);
    n.blk = blk[3:0];
    return n;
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
        if (b) n = ipred_next(s.blk);
        else begin
          n.phase = M_IPR;
          n.cnt   = '0;
          n.val   = '0;
        end
      end
      M_IPR: begin
        if (s.cnt == 6'd2) n = ipred_next(s.blk);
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
  // Contexts, clause 9.3.3.1.1
  // ==========================================================================
  // ref_idx > 0 of the quadrants of this macroblock
  logic [1:0][3:0] ref_gt0;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int q = 0; q < 4; q++) ref_gt0[l][q] = rec_d.ref_idx[l][q] != '0;
    end
  end


  // A bin depends on a few fields of the state; the others serve the steps.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bin_t state_bin(input mstate_t s, input logic [1:0][3:0] gt0);
    bin_t       b;
    logic [1:0] inc;
    logic       cond_a;
    logic       cond_b;
    logic [3:0] first;
    logic [1:0] x4;
    logic [1:0] y4;
    logic [7:0] sum;
    logic [6:0] abs_a;
    logic [6:0] abs_b;
    logic [8:0] off;
    logic [8:0] base;
    logic [3:0] blk_a;
    logic [3:0] blk_b;
    b      = no_bin();
    cond_a = 1'b0;
    cond_b = 1'b0;
    first  = first_block(rec_d.part, s.part, rec_d.sub_part[s.part], s.sub);
    x4     = {first[2], first[0]};
    y4     = {first[3], first[1]};
    blk_a  = left_blk(first);
    blk_b  = up_blk(first);
    off    = is_b ? 9'd32 : 9'd17;
    unique case (s.phase)
      M_SKIP: begin
        inc = 2'(nb.mb_a.avail && !nb.mb_a.skip) + 2'(nb.mb_b.avail && !nb.mb_b.skip);
        b   = mb_bin((is_b ? 9'd24 : 9'd11) + 9'(inc));
      end
      M_FIELD: begin
        inc = 2'(nb.pair_a_field) + 2'(nb.pair_b_field);
        b   = mb_bin(9'd70 + 9'(inc));
      end
      M_TI0: begin
        inc = 2'(nb.mb_a.avail && !nb.mb_a.i_nxn) + 2'(nb.mb_b.avail && !nb.mb_b.i_nxn);
        b   = mb_bin(s.sfx ? off : 9'd3 + 9'(inc));
      end
      M_TIT: b = terminate_bin();
      M_TIL: b = mb_bin(s.sfx ? off + 9'd1 : 9'd6);
      M_TIC0: b = mb_bin(s.sfx ? off + 9'd2 : 9'd7);
      M_TIC1: b = mb_bin(s.sfx ? off + 9'd2 : 9'd8);
      M_TIP0: b = mb_bin(s.sfx ? off + 9'd3 : 9'd9);
      M_TIP1: b = mb_bin(s.sfx ? off + 9'd3 : 9'd10);
      M_TP0: b = mb_bin(9'd14);
      M_TP1: b = mb_bin(9'd15);
      M_TP2: b = mb_bin(s.val[0] ? 9'd17 : 9'd16);
      M_TB0: begin
        inc = 2'(nb.mb_a.avail && !nb.mb_a.b_skip_direct) +
            2'(nb.mb_b.avail && !nb.mb_b.b_skip_direct);
        b = mb_bin(9'd27 + 9'(inc));
      end
      M_TB1: b = mb_bin(9'd30);
      M_TB2S, M_TBX: b = mb_bin(9'd32);
      M_TBB: b = mb_bin((s.cnt == 6'd0) ? 9'd31 : 9'd32);
      M_SP0: b = mb_bin(9'd21);
      M_SP1: b = mb_bin(9'd22);
      M_SP2: b = mb_bin(9'd23);
      M_SB0: b = mb_bin(9'd36);
      M_SB1: b = mb_bin(9'd37);
      M_SB2: b = mb_bin(9'd38);
      M_SBL, M_SB3, M_SB4, M_SB5, M_SB6: b = mb_bin(9'd39);
      M_REF: begin
        if (s.cnt == 6'd0) begin
          cond_a = (x4 != 2'd0) ? gt0[s.lst][blk_a[3:2]] : nb.edge_a.ref_cond[s.lst][y4[1]];
          cond_b = (y4 != 2'd0) ? gt0[s.lst][blk_b[3:2]] : nb.edge_b.ref_cond[s.lst][x4[1]];
          b = mb_bin(9'd54 + 9'(cond_a) + 9'({cond_b, 1'b0}));
        end else b = mb_bin((s.cnt == 6'd1) ? 9'd58 : 9'd59);
      end
      M_MVD: begin
        base = s.comp ? 9'd47 : 9'd40;
        if (s.cnt == 6'd0) begin
          abs_a = (x4 != 2'd0) ? abs_d[s.lst][blk_a][s.comp] : nb.edge_a.abs_mvd[y4][s.lst][s.comp];
          abs_b = (y4 != 2'd0) ? abs_d[s.lst][blk_b][s.comp] : nb.edge_b.abs_mvd[x4][s.lst][s.comp];
          sum = {1'b0, abs_a} + {1'b0, abs_b};
          b = mb_bin(base + ((sum < 8'd3) ? 9'd0 : ((sum > 8'd32) ? 9'd2 : 9'd1)));
        end else b = mb_bin(base + ((s.cnt >= 6'd4) ? 9'd6 : 9'(s.cnt) + 9'd2));
      end
      M_MSU, M_MSB, M_MSGN: b = bypass_bin();
      M_T8I, M_T8P: begin
        inc = 2'(nb.mb_a.transform_8x8) + 2'(nb.mb_b.transform_8x8);
        b   = mb_bin(9'd399 + 9'(inc));
      end
      M_IPF: b = mb_bin(9'd68);
      M_IPR: b = mb_bin(9'd69);
      M_CHR0: begin
        inc = 2'(nb.mb_a.chroma_mode_nz) + 2'(nb.mb_b.chroma_mode_nz);
        b   = mb_bin(9'd64 + 9'(inc));
      end
      M_CHR1, M_CHR2: b = mb_bin(9'd67);
      M_CBP: begin
        // The mbp store reports the raw coded_block_pattern bits, I_PCM as
        // all ones, so condTermFlagN is an available neighbour with a zero bit.
        cond_a = s.cnt[0] ? !s.val[4'(s.cnt[1:0]-2'd1)] :
            (nb.edge_a.avail[{s.cnt[1], 1'b0}] && !nb.edge_a.cbp_luma[s.cnt[1]]);
        cond_b = s.cnt[1] ? !s.val[4'(s.cnt[1:0]-2'd2)] :
            (nb.edge_b.avail[{s.cnt[0], 1'b0}] && !nb.edge_b.cbp_luma[s.cnt[0]]);
        b = mb_bin(9'd73 + 9'(cond_a) + 9'({cond_b, 1'b0}));
      end
      M_CBPC0: begin
        cond_a = nb.mb_a.cbp_chroma != 2'd0;
        cond_b = nb.mb_b.cbp_chroma != 2'd0;
        b = mb_bin(9'd77 + 9'(cond_a) + 9'({cond_b, 1'b0}));
      end
      M_CBPC1: begin
        cond_a = nb.mb_a.cbp_chroma == 2'd2;
        cond_b = nb.mb_b.cbp_chroma == 2'd2;
        b = mb_bin(9'd81 + 9'(cond_a) + 9'({cond_b, 1'b0}));
      end
      M_QPD: begin
        if (s.cnt == 6'd0) b = mb_bin(qpd_prev_nz ? 9'd61 : 9'd60);
        else b = mb_bin((s.cnt == 6'd1) ? 9'd62 : 9'd63);
      end
      M_EOS: b = terminate_bin();
      default: b = no_bin();
    endcase
    return b;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Intra prediction mode bins in pairs
  // ==========================================================================
  // prev_intra_pred_mode_flag and rem_intra_pred_mode use ctxIdx 68 and 69
  // only, so two of them share a request.
  function automatic logic ipred_phase(input mphase_e phase);
    return (phase == M_IPF) || (phase == M_IPR);
  endfunction

  function automatic mstate_t step_ipred(input mstate_t s, input logic b);
    mstate_t n;
    n = s;
    if (s.phase == M_IPF) begin
      if (b) n = ipred_next(s.blk);
      else begin
        n.phase = M_IPR;
        n.cnt   = '0;
        n.val   = '0;
      end
    end else if (s.phase == M_IPR) begin
      if (s.cnt == 6'd2) n = ipred_next(s.blk);
      else begin
        n.val[4'(s.cnt[1:0])] = b;
        n.cnt                 = s.cnt + 6'd1;
      end
    end
    return n;
  endfunction

  function automatic bin_t ipred_bin(input mphase_e phase);
    return mb_bin((phase == M_IPF) ? 9'd68 : 9'd69);
  endfunction

  // After the second bin of a pair the state is an intra mode bin or
  // intra_chroma_pred_mode, so a short request function serves it. Only the
  // phases of the states after each value of bin 1 matter.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic req_t request_ipred(input mstate_t s);
    req_t          r;
    mstate_t       s0;
    mstate_t       s1;
    logic    [1:0] inc;
    r = '0;
    if (ipred_phase(s.phase)) begin
      r.bin1 = ipred_bin(s.phase);
      if (!SMALL) begin
        s0 = step_ipred(s, 1'b0);
        s1 = step_ipred(s, 1'b1);
        if (ipred_phase(s0.phase)) r.bin2_if0 = ipred_bin(s0.phase);
        if (ipred_phase(s1.phase)) r.bin2_if1 = ipred_bin(s1.phase);
        r.same_if0 = r.bin2_if0.valid && (r.bin2_if0.idx == r.bin1.idx);
        r.same_if1 = r.bin2_if1.valid && (r.bin2_if1.idx == r.bin1.idx);
      end
    end else begin
      inc    = 2'(nb.mb_a.chroma_mode_nz) + 2'(nb.mb_b.chroma_mode_nz);
      r.bin1 = mb_bin(9'd64 + 9'(inc));
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the phases of the states after each value of bin 1 matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic req_t request(input mstate_t s, input logic [1:0][3:0] gt0);
    req_t    r;
    mstate_t s0;
    mstate_t s1;
    r      = '0;
    r.bin1 = state_bin(s, gt0);
    if (!SMALL && ipred_phase(s.phase)) begin
      s0 = step_ipred(s, 1'b0);
      s1 = step_ipred(s, 1'b1);
      if (ipred_phase(s0.phase)) r.bin2_if0 = ipred_bin(s0.phase);
      if (ipred_phase(s1.phase)) r.bin2_if1 = ipred_bin(s1.phase);
      r.same_if0 = r.bin2_if0.valid && (r.bin2_if0.idx == r.bin1.idx);
      r.same_if1 = r.bin2_if1.valid && (r.bin2_if1.idx == r.bin1.idx);
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Next candidates
  // ==========================================================================
  mstate_t [1:0] s_bin1;
  mstate_t [3:0] s_next;

  always_comb begin
    logic [1:0][3:0] gt0;
    logic            two;
    s_bin1[0] = step(s_cur, 1'b0);
    s_bin1[1] = step(s_cur, 1'b1);
    for (int o = 0; o < 4; o++) begin
      two       = o[0] ? cur.bin2_if1.valid : cur.bin2_if0.valid;
      s_next[o] = two ? step_ipred(s_bin1[o[0]], o[1]) : s_bin1[o[0]];
      // A ref_idx that this bin ends is a neighbour of the next partition
      gt0       = ref_gt0;
      if ((s_cur.phase == M_REF) && !o[0]) begin
        for (int q = 0; q < 4; q++) begin
          if (part_quads(rec_d.part, s_cur.part) [q]) gt0[s_cur.lst][q] = s_cur.cnt != 6'd0;
        end
      end
      next[o] = two ? request_ipred(s_next[o]) : request(s_bin1[o[0]], gt0);
    end
  end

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
