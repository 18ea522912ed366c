// ============================================================================
// ids_cabac_resid.sv : residual block bins, maps, levels and signs
// ============================================================================

// The sequencer state names the next bin. For each outcome of the request in
// flight the next state and its request (with the second bin for both values
// of its first bin) are formed a cycle ahead and registered; the response picks
// one. Levels, the significance map and the coded block flags are updated from
// the bins themselves when the response arrives.
module ids_cabac_resid
  import ids_pkg::*;
  import ids_cabac_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Macroblock to parse, sampled at start
    input  logic          start,
    input  logic          i16,
    input  logic          t8x8,
    input  logic    [5:0] cbp,
    input  logic          intra,
    input  logic          field,
    // The record also serves the macroblock layer and the CAVLC decoder
    /* verilator lint_off UNUSEDSIGNAL */
    input  nb_ctx_t       nb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          done,

    // Engine request
    input  logic       go,
    output logic       fire,
    output logic       hold,
    output req_t       cur,
    output req_t [3:0] next,
    output cat_t       view_cat,

    // Engine response
    input logic rsp_valid,
    input logic rsp_bin1,
    input logic rsp_bin2,
    input logic rsp_two,

    // Level buffers, two blocks
    input  logic        [           1:0] buf_free,
    output logic                         lvl_buf,
    output logic                         lvl_we,
    output logic        [           5:0] lvl_pos,
    output logic signed [   LEVEL_W-1:0] lvl_value,
    output logic                         blk_done,
    output logic        [BLK_SLOT_W-1:0] blk_slot,
    output logic                         blk_8x8,

    // Record fields
    output logic [15:0]           cbf_luma,
    output logic [ 1:0][3:0]      cbf_chroma_ac,
    output logic [ 2:0]           cbf_dc,
    output logic [15:0][4:0]      total_luma,
    output logic [ 1:0][3:0][4:0] total_chroma,

    // Errors
    output logic err_syntax,
    output logic err_range
);

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  typedef enum logic [3:0] {
    RP_IDLE,
    RP_CBF,     // coded_block_flag
    RP_BSTART,  // 8x8 block entry, no bin
    RP_SIG,     // significant_coeff_flag[pos]
    RP_LAST,    // last_significant_coeff_flag[pos]
    RP_LV0,     // first prefix bin of coeff_abs_level_minus1
    RP_LVK,     // prefix bin pos, 1..13
    RP_SFU,     // Exp-Golomb suffix, pos ones so far
    RP_SFB,     // Exp-Golomb suffix, pos bits left
    RP_SIGN,    // coeff_sign_flag
    RP_DONE
  } rphase_e;

  // cnt: significant coefficients before pos in the map, coefficients left
  // after the current one in the levels.
  typedef struct packed {
    rphase_e               phase;
    logic [BLK_SLOT_W-1:0] slot;
    logic [5:0]            pos;
    logic [6:0]            cnt;
    logic [1:0]            eq1;
    logic [2:0]            gt1;
    logic                  big;
  } rstate_t;

  localparam int unsigned SUFFIX_MAX = 24;

  // ==========================================================================
  // Macroblock information
  // ==========================================================================
  logic       i16_q;
  logic       t8x8_q;
  logic [5:0] cbp_q;
  logic       intra_q;
  logic       field_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i16_q   <= 1'b0;
      t8x8_q  <= 1'b0;
      cbp_q   <= '0;
      intra_q <= 1'b0;
      field_q <= 1'b0;
    end else if (start) begin
      i16_q   <= i16;
      t8x8_q  <= t8x8;
      cbp_q   <= cbp;
      intra_q <= intra;
      field_q <= field;
    end
  end

  // ==========================================================================
  // Candidate registers
  // ==========================================================================
  rstate_t [3:0] cand_s_q;
  req_t    [3:0] cand_r_q;
  rstate_t       hold_s_q;
  req_t          hold_r_q;
  logic          pend_q;
  logic          buf_sel_q;
  logic    [1:0] outcome;
  rstate_t       s_cur;
  logic          wait_buffer;

  assign outcome = {rsp_two && rsp_bin2, rsp_bin1};
  assign s_cur = pend_q ? cand_s_q[outcome] : hold_s_q;
  assign cur = pend_q ? cand_r_q[outcome] : hold_r_q;

  // ==========================================================================
  // Next block and its coded_block_flag context
  // ==========================================================================
  logic [          26:0]      coded;
  logic [           4:0]      here;
  logic                       nxt_valid;
  logic [BLK_SLOT_W-1:0]      nxt_slot;
  cat_t                       nxt_cat;
  bin_t                       nxt_cbf;
  cat_t                       cur_cat;

  // cbf bits of this macroblock, from the datapath
  logic [          15:0]      cbf_luma_q;
  logic [           1:0][3:0] cbf_chroma_q;

  always_comb begin
    logic found;
    coded = coded_order(i16_q, t8x8_q, cbp_q);
    if (start) coded = coded_order(i16, t8x8, cbp);
    here      = slot_order(s_cur.slot);
    found     = 1'b0;
    nxt_valid = 1'b0;
    nxt_slot  = '0;
    for (int p = 0; p < 27; p++) begin
      if (!found && coded[p] && ((s_cur.phase == RP_IDLE) || (s_cur.phase == RP_DONE) ||
                                 (5'(p) > here))) begin
        found     = 1'b1;
        nxt_valid = 1'b1;
        nxt_slot  = order_slot(5'(p));
      end
    end
    nxt_cat = slot_cat(nxt_slot, start ? i16 : i16_q, start ? t8x8 : t8x8_q);
    cur_cat = slot_cat(s_cur.slot, i16_q, t8x8_q);
  end

  // condTermFlagA + 2 * condTermFlagB, clause 9.3.3.1.1.9. The flags of this
  // macroblock clear at start, so the first block must not see the last ones.
  logic [15:0]      cbf_luma_mb;
  logic [ 1:0][3:0] cbf_chroma_mb;

  assign cbf_luma_mb   = start ? '0 : cbf_luma_q;
  assign cbf_chroma_mb = start ? '0 : cbf_chroma_q;

  always_comb begin
    logic       cond_a;
    logic       cond_b;
    logic       is_intra;
    logic [1:0] x4;
    logic [1:0] y4;
    logic [3:0] blk;
    logic       comp;
    logic [1:0] k;
    logic [1:0] inc;
    is_intra = start ? intra : intra_q;
    cond_a = 1'b0;
    cond_b = 1'b0;
    blk = nxt_slot[3:0];
    x4 = {blk[2], blk[0]};
    y4 = {blk[3], blk[1]};
    comp = (nxt_slot >= 5'd23) || (nxt_slot == SLOT_CR_DC);
    k = 2'(nxt_slot - (comp ? 5'd23 : SLOT_AC0));
    unique case (nxt_cat)
      3'd0: begin
        cond_a = nb.mb_a.avail ? nb.mb_a.cbf_dc[0] : is_intra;
        cond_b = nb.mb_b.avail ? nb.mb_b.cbf_dc[0] : is_intra;
      end
      3'd3: begin
        cond_a = nb.mb_a.avail ? nb.mb_a.cbf_dc[1+comp] : is_intra;
        cond_b = nb.mb_b.avail ? nb.mb_b.cbf_dc[1+comp] : is_intra;
      end
      3'd4: begin
        if (k[0]) cond_a = cbf_chroma_mb[comp][k-2'd1];
        else
          cond_a = nb.edge_a.chroma_avail[comp][k[1]] ? nb.edge_a.cbf_chroma_ac[comp][k[1]] :
              is_intra;
        if (k[1]) cond_b = cbf_chroma_mb[comp][k-2'd2];
        else
          cond_b = nb.edge_b.chroma_avail[comp][k[0]] ? nb.edge_b.cbf_chroma_ac[comp][k[0]] :
              is_intra;
      end
      default: begin
        if (x4 != 2'd0) cond_a = cbf_luma_mb[{y4[1], x4[1]^(x4==2'd2), y4[0], ~x4[0]}];
        else cond_a = nb.edge_a.avail[y4] ? nb.edge_a.cbf_luma[y4] : is_intra;
        if (y4 != 2'd0) cond_b = cbf_luma_mb[{y4[1]^(y4==2'd2), x4[1], ~y4[0], x4[0]}];
        else cond_b = nb.edge_b.avail[x4] ? nb.edge_b.cbf_luma[x4] : is_intra;
      end
    endcase
    inc = {1'b0, cond_a} + {cond_b, 1'b0};
    nxt_cbf =
        decision_bin(CBF_BASE[nxt_cat] + 9'(inc), RD_CBF, 7'(CBF_BASE[nxt_cat] + 9'(inc) - 9'd85));
  end

  // ==========================================================================
  // Context bins of the current block
  // ==========================================================================
  ctx_idx_t sig_base;
  ctx_idx_t last_base;
  ctx_idx_t abs_base;
  logic [5:0] cur_last;

  assign sig_base  = field_q ? SIG_FIELD_BASE[cur_cat] : SIG_FRAME_BASE[cur_cat];
  assign last_base = field_q ? LAST_FIELD_BASE[cur_cat] : LAST_FRAME_BASE[cur_cat];
  assign abs_base  = ABS_BASE[cur_cat];
  assign cur_last  = cat_last(cur_cat);
  assign view_cat  = cur_cat;

  // A bin depends on a few fields of the state; the others serve the steps.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bin_t state_bin(input rstate_t s);
    logic [3:0] inc;
    bin_t       b;
    b   = no_bin();
    inc = 4'(s.pos);
    unique case (s.phase)
      RP_CBF: b = nxt_cbf;
      RP_SIG: begin
        if (cur_cat == 3'd3) inc = (s.pos > 6'd2) ? 4'd2 : 4'(s.pos);
        else if (cur_cat == 3'd5) inc = field_q ? SIG8X8_FIELD[s.pos] : SIG8X8_FRAME[s.pos];
        b = decision_bin(sig_base + 9'(inc), RD_SIG, 7'(inc));
      end
      RP_LAST: begin
        if (cur_cat == 3'd3) inc = (s.pos > 6'd2) ? 4'd2 : 4'(s.pos);
        else if (cur_cat == 3'd5) inc = LAST8X8[s.pos];
        b = decision_bin(last_base + 9'(inc), RD_LAST, 7'(inc));
      end
      RP_LV0: begin
        inc = (s.gt1 != 3'd0) ? 4'd0 : ((s.eq1 == 2'd3) ? 4'd4 : 4'(s.eq1) + 4'd1);
        b   = decision_bin(abs_base + 9'(inc), RD_ABS, 7'(inc));
      end
      RP_LVK: begin
        if (cur_cat == 3'd3) inc = 4'd5 + ((s.gt1 > 3'd3) ? 4'd3 : 4'(s.gt1));
        else inc = 4'd5 + 4'(s.gt1);
        b = decision_bin(abs_base + 9'(inc), RD_ABS, 7'(inc));
      end
      RP_SFU, RP_SFB, RP_SIGN: b = bypass_bin();
      default: b = no_bin();
    endcase
    return b;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // One bin of progress
  // ==========================================================================
  function automatic rstate_t enter_block();
    rstate_t n;
    n = '0;
    n.slot = nxt_slot;
    if (!nxt_valid) n.phase = RP_DONE;
    else if (nxt_cat == 3'd5) n.phase = RP_BSTART;
    else n.phase = RP_CBF;
    return n;
  endfunction

  function automatic rstate_t levels(input rstate_t s, input logic [6:0] left);
    rstate_t n;
    n       = s;
    n.phase = RP_LV0;
    n.cnt   = left;
    n.eq1   = '0;
    n.gt1   = '0;
    n.big   = 1'b0;
    return n;
  endfunction

  function automatic rstate_t step(input rstate_t s, input logic b);
    rstate_t n;
    n = s;
    unique case (s.phase)
      RP_IDLE: if (start) n = enter_block();
      RP_DONE: if (start) n = enter_block();
      RP_CBF: begin
        if (b) begin
          n.phase = RP_SIG;
          n.pos   = '0;
          n.cnt   = '0;
        end else begin
          n = enter_block();
        end
      end
      RP_BSTART: begin
        n.phase = RP_SIG;
        n.pos   = '0;
        n.cnt   = '0;
      end
      RP_SIG: begin
        if (b) n.phase = RP_LAST;
        else if (s.pos + 6'd1 == cur_last) n = levels(s, s.cnt);
        else n.pos = s.pos + 6'd1;
      end
      RP_LAST: begin
        if (b) n = levels(s, s.cnt);
        else if (s.pos + 6'd1 == cur_last) n = levels(s, s.cnt + 7'd1);
        else begin
          n.phase = RP_SIG;
          n.pos   = s.pos + 6'd1;
          n.cnt   = s.cnt + 7'd1;
        end
      end
      RP_LV0: begin
        if (b) begin
          n.phase = RP_LVK;
          n.pos   = 6'd1;
          n.big   = 1'b1;
        end else begin
          n.phase = RP_SIGN;
        end
      end
      RP_LVK: begin
        if (!b) n.phase = RP_SIGN;
        else if (s.pos == 6'd13) begin
          n.phase = RP_SFU;
          n.pos   = '0;
        end else n.pos = s.pos + 6'd1;
      end
      RP_SFU: begin
        if (b) n.pos = (s.pos == 6'(SUFFIX_MAX + 1)) ? s.pos : s.pos + 6'd1;
        else if (s.pos == 6'd0) n.phase = RP_SIGN;
        else n.phase = RP_SFB;
      end
      RP_SFB: begin
        if (s.pos == 6'd1) n.phase = RP_SIGN;
        else n.pos = s.pos - 6'd1;
      end
      RP_SIGN: begin
        if (s.cnt == 7'd0) n = enter_block();
        else begin
          n.phase = RP_LV0;
          n.cnt   = s.cnt - 7'd1;
          n.big   = 1'b0;
          if (s.big) n.gt1 = (s.gt1 == 3'd4) ? s.gt1 : s.gt1 + 3'd1;
          else n.eq1 = (s.eq1 == 2'd3) ? s.eq1 : s.eq1 + 2'd1;
        end
      end
      default: n = s;
    endcase
    return n;
  endfunction

  function automatic logic in_block(input rphase_e phase);
    return (phase == RP_SIG) || (phase == RP_LAST) || (phase == RP_LV0) || (phase == RP_LVK) ||
        (phase == RP_SFU) || (phase == RP_SFB) || (phase == RP_SIGN);
  endfunction

  // Request of a state: its bin, and for a bin inside a block the bin that
  // follows each of its values while it stays inside the block
  function automatic req_t request(input rstate_t s);
    req_t    r;
    rstate_t s0;
    rstate_t s1;
    r          = '0;
    r.bin1     = state_bin(s);
    r.bin2_if0 = no_bin();
    r.bin2_if1 = no_bin();
    if (!SMALL && in_block(s.phase)) begin
      s0 = step(s, 1'b0);
      s1 = step(s, 1'b1);
      if (in_block(s0.phase)) r.bin2_if0 = state_bin(s0);
      if (in_block(s1.phase)) r.bin2_if1 = state_bin(s1);
    end
    r.same_if0 = r.bin2_if0.valid && (r.bin2_if0.kind == BIN_DECISION) &&
        (r.bin1.kind == BIN_DECISION) && (r.bin2_if0.idx == r.bin1.idx);
    r.same_if1 = r.bin2_if1.valid && (r.bin2_if1.kind == BIN_DECISION) &&
        (r.bin1.kind == BIN_DECISION) && (r.bin2_if1.idx == r.bin1.idx);
    return r;
  endfunction

  // ==========================================================================
  // Next candidates
  // ==========================================================================
  rstate_t [1:0] s_bin1;
  rstate_t [3:0] s_next;

  always_comb begin
    logic two;
    s_bin1[0] = step(s_cur, 1'b0);
    s_bin1[1] = step(s_cur, 1'b1);
    for (int o = 0; o < 4; o++) begin
      two       = o[0] ? cur.bin2_if1.valid : cur.bin2_if0.valid;
      s_next[o] = two ? step(s_bin1[o[0]], o[1]) : s_bin1[o[0]];
      next[o]   = request(s_next[o]);
    end
  end

  // A block starts only with a free level buffer. When this cycle's response
  // ends the previous block, the new block takes the other buffer.
  assign wait_buffer = ((s_cur.phase == RP_CBF) || (s_cur.phase == RP_BSTART)) &&
      !buf_free[buf_sel_q ^ blk_done];
  assign fire = cur.bin1.valid && go && !wait_buffer && !abort;
  assign hold = cur.bin1.valid || wait_buffer;
  assign done = (s_cur.phase == RP_DONE);

  rstate_t       fired_s_q;
  rstate_t [1:0] fired_mid_q;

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
      fired_s_q   <= s_cur;
      fired_mid_q <= s_bin1;
    end
  end

  // ==========================================================================
  // Datapath: map, levels and coded block flags from the bins
  // ==========================================================================
  logic [          63:0]           mask_q;
  logic [           5:0]           coef_q;
  logic [           6:0]           total_q;
  logic [          16:0]           value_q;
  logic                            over_q;
  logic [          15:0][4:0]      total_luma_q;
  logic [           1:0][3:0][4:0] total_chroma_q;
  logic [           2:0]           cbf_dc_q;

  logic [          63:0]           mask_d;
  logic [           5:0]           coef_d;
  logic [           6:0]           total_d;
  logic [          16:0]           value_d;
  logic                            over_d;
  logic                            cbf_set;
  logic [BLK_SLOT_W-1:0]           cbf_slot;

  function automatic logic [5:0] below(input logic [63:0] mask, input logic [5:0] pos);
    logic [5:0] r;
    r = '0;
    for (int i = 0; i < 64; i++) begin
      if (mask[i] && (6'(i) < pos)) r = 6'(i);
    end
    return r;
  endfunction

  function automatic logic [4:0] saturate_count(input logic [6:0] count);
    return (count > 7'd16) ? 5'd16 : 5'(count);
  endfunction

  // A bin's update needs its phase, position and counts, not the context counters
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    rstate_t        s;
    logic           b;
    logic    [17:0] add;
    logic    [17:0] magnitude;
    cat_t           cat;

    add        = '0;
    magnitude  = '0;
    blk_slot   = fired_s_q.slot;
    blk_8x8    = (slot_cat(fired_s_q.slot, i16_q, t8x8_q) == 3'd5);
    mask_d     = mask_q;
    coef_d     = coef_q;
    total_d    = total_q;
    value_d    = value_q;
    over_d     = over_q;
    cbf_set    = 1'b0;
    cbf_slot   = '0;
    lvl_we     = 1'b0;
    lvl_pos    = '0;
    lvl_value  = '0;
    blk_done   = 1'b0;
    err_syntax = 1'b0;
    err_range  = 1'b0;

    for (int n = 0; n < 2; n++) begin
      s   = (n == 0) ? fired_s_q : fired_mid_q[rsp_bin1];
      b   = (n == 0) ? rsp_bin1 : rsp_bin2;
      cat = slot_cat(s.slot, i16_q, t8x8_q);
      if (pend_q && rsp_valid && ((n == 0) || rsp_two)) begin
        unique case (s.phase)
          RP_CBF: begin
            cbf_set  = b;
            cbf_slot = s.slot;
          end
          RP_SIG: begin
            if (s.pos == 6'd0) mask_d = '0;
            if (b) mask_d[s.pos] = 1'b1;
            else if (s.pos + 6'd1 == cat_last(cat)) begin
              mask_d[s.pos+6'd1] = 1'b1;
              coef_d             = s.pos + 6'd1;
              total_d            = s.cnt + 7'd1;
            end
          end
          RP_LAST: begin
            if (b) begin
              coef_d  = s.pos;
              total_d = s.cnt + 7'd1;
            end else if (s.pos + 6'd1 == cat_last(cat)) begin
              mask_d[s.pos+6'd1] = 1'b1;
              coef_d             = s.pos + 6'd1;
              total_d            = s.cnt + 7'd2;
            end
          end
          RP_LV0: begin
            value_d = 17'(b);
            over_d  = 1'b0;
          end
          RP_LVK:  if (b) value_d = 17'(s.pos) + 17'd1;
          RP_SFU: begin
            if (b) begin
              if (s.pos >= 6'(SUFFIX_MAX)) err_syntax = 1'b1;
              if (s.pos >= 6'd17) over_d = 1'b1;
              else begin
                add     = {1'b0, value_d} + (18'd1 << s.pos);
                value_d = add[16:0];
                over_d  = over_d || add[17];
              end
            end
          end
          RP_SFB: begin
            if (b) begin
              if (s.pos > 6'd17) over_d = 1'b1;
              else begin
                add     = {1'b0, value_d} + (18'd1 << (s.pos - 6'd1));
                value_d = add[16:0];
                over_d  = over_d || add[17];
              end
            end
          end
          RP_SIGN: begin
            // Levels past the 16-bit range saturate
            magnitude = {1'b0, value_d} + 18'd1;
            if (b) begin
              if (over_d || (magnitude > 18'd32768)) begin
                lvl_value = 16'sh8000;
                err_range = 1'b1;
              end else lvl_value = LEVEL_W'(-magnitude);
            end else begin
              if (over_d || (magnitude > 18'd32767)) begin
                lvl_value = 16'sh7fff;
                err_range = 1'b1;
              end else lvl_value = LEVEL_W'(magnitude);
            end
            lvl_we   = 1'b1;
            lvl_pos  = ((cat == 3'd1) || (cat == 3'd4)) ? coef_d + 6'd1 : coef_d;
            coef_d   = below(mask_d, coef_d);
            blk_done = (s.cnt == 7'd0);
          end
          default: ;
        endcase
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign lvl_buf = buf_sel_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mask_q    <= '0;
      coef_q    <= '0;
      total_q   <= '0;
      value_q   <= '0;
      over_q    <= 1'b0;
      buf_sel_q <= 1'b0;
    end else begin
      mask_q  <= mask_d;
      coef_q  <= coef_d;
      total_q <= total_d;
      value_q <= value_d;
      over_q  <= over_d;
      if (blk_done) buf_sel_q <= !buf_sel_q;
    end
  end

  // Record fields, cleared for each macroblock
  always_ff @(posedge clk) begin
    logic [1:0] k;
    if (!rst_n || abort || start) begin
      cbf_luma_q     <= '0;
      cbf_chroma_q   <= '0;
      cbf_dc_q       <= '0;
      total_luma_q   <= '0;
      total_chroma_q <= '0;
    end else begin
      if (cbf_set) begin
        k = 2'(cbf_slot - SLOT_AC0);
        unique case (cbf_slot)
          SLOT_LUMA_DC: cbf_dc_q[0] <= 1'b1;
          SLOT_CB_DC:   cbf_dc_q[1] <= 1'b1;
          SLOT_CR_DC:   cbf_dc_q[2] <= 1'b1;
          default: begin
            if (cbf_slot < 5'd16) cbf_luma_q[cbf_slot[3:0]] <= 1'b1;
            else cbf_chroma_q[cbf_slot>=5'd23][k] <= 1'b1;
          end
        endcase
      end
      if (blk_done) begin
        k = 2'(blk_slot - SLOT_AC0);
        if (blk_8x8) begin
          for (int i = 0; i < 4; i++) begin
            cbf_luma_q[{blk_slot[3:2], 2'(i)}]   <= 1'b1;
            total_luma_q[{blk_slot[3:2], 2'(i)}] <= saturate_count(total_q);
          end
        end else if (blk_slot < 5'd16) begin
          total_luma_q[blk_slot[3:0]] <= saturate_count(total_q);
        end else if (blk_slot >= SLOT_AC0) begin
          total_chroma_q[blk_slot>=5'd23][k] <= saturate_count(total_q);
        end
      end
    end
  end

  assign cbf_luma      = cbf_luma_q;
  assign cbf_chroma_ac = cbf_chroma_q;
  assign cbf_dc        = cbf_dc_q;
  assign total_luma    = total_luma_q;
  assign total_chroma  = total_chroma_q;

endmodule
