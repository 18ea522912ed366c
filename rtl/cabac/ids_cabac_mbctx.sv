// ============================================================================
// ids_cabac_mbctx.sv : context selection of the candidate requests
// ============================================================================

// Each candidate state after the bins in flight gets its request here, from
// the neighbour context and the record so far.
module ids_cabac_mbctx
  import ids_pkg::*;
  import ids_cabac_pkg::*;
  import ids_cabac_mb_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                             is_b,
    input  logic                             qpd_prev_nz,
    input  logic       [1:0][15:0][1:0][6:0] abs_d,
    // A context reads a few fields of each
    /* verilator lint_off UNUSEDSIGNAL */
    input  nb_ctx_t                          nb,
    input  mb_syntax_t                       rec_d,
    input  mstate_t                          s_cur,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [1:0]                 two,
    input  mstate_t    [1:0]                 s_bin1,
    input  mstate_t    [3:0]                 s_next,
    output req_t       [3:0]                 next
);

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
        s0 = step_ipred(s, 1'b0, rec_d.transform_8x8);
        s1 = step_ipred(s, 1'b1, rec_d.transform_8x8);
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
      s0 = step_ipred(s, 1'b0, rec_d.transform_8x8);
      s1 = step_ipred(s, 1'b1, rec_d.transform_8x8);
      if (ipred_phase(s0.phase)) r.bin2_if0 = ipred_bin(s0.phase);
      if (ipred_phase(s1.phase)) r.bin2_if1 = ipred_bin(s1.phase);
      r.same_if0 = r.bin2_if0.valid && (r.bin2_if0.idx == r.bin1.idx);
      r.same_if1 = r.bin2_if1.valid && (r.bin2_if1.idx == r.bin1.idx);
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Candidate requests
  // ==========================================================================
  always_comb begin
    logic [1:0][3:0] gt0;
    for (int o = 0; o < 4; o++) begin
      // A ref_idx that this bin ends is a neighbour of the next partition
      gt0 = ref_gt0;
      if ((s_cur.phase == M_REF) && !o[0]) begin
        for (int q = 0; q < 4; q++) begin
          if (part_quads(rec_d.part, s_cur.part) [q]) gt0[s_cur.lst][q] = s_cur.cnt != 6'd0;
        end
      end
      next[o] = two[o[0]] ? request_ipred(s_next[o]) : request(s_bin1[o[0]], gt0);
    end
  end

endmodule
