// ============================================================================
// ids_cabac_ctx.sv : segmented context memory and context cache registers
// ============================================================================

// The sequencers name contexts by index only. For every possible outcome of
// the request in flight this module reads the states of the next request's
// contexts into cache registers, and the engine's response selects one set in
// the following cycle. A state that the response itself updates is forwarded
// from the engine, so a request can follow every cycle.
module ids_cabac_ctx
  import ids_cabac_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Initialization, eight contexts a cycle
    input logic             init_valid,
    input logic       [5:0] init_row,
    input ctx_state_t [7:0] init_state,

    // Residual view of one block category
    input cat_t view_cat,
    input logic view_field,

    // Macroblock-layer sequencer, one bin a request
    input logic       mb_fire,
    input logic       mb_hold,
    input req_t       mb_cur,
    input req_t [3:0] mb_next,

    // Residual sequencer, candidates by {bin 2, bin 1}
    input logic       res_fire,
    input logic       res_hold,
    input req_t       res_cur,
    input req_t [3:0] res_next,
    input logic       res_active,

    // Engine response
    input logic       rsp_valid,
    input logic       rsp_bin1,
    input logic       rsp_bin2,
    input logic       rsp_two,
    input ctx_state_t rsp_state1,
    input ctx_state_t rsp_state2,

    // States of the request to the engine
    output ctx_state_t req_state1,
    output ctx_state_t req_state2_if0,
    output ctx_state_t req_state2_if1
);

  // ==========================================================================
  // Segments
  // ==========================================================================
  typedef enum logic [2:0] {
    SEG_NONE,
    SEG_MB,
    SEG_CBF,
    SEG_SIG,
    SEG_LAST,
    SEG_ABS
  } seg_e;

  typedef struct packed {
    seg_e       seg;
    logic       field;
    logic [6:0] index;
  } place_t;

  // Segment and index of a ctxIdx
  function automatic place_t locate(input ctx_idx_t ctx);
    place_t      p;
    int unsigned idx;
    idx = int'(ctx);
    p   = '{seg: SEG_NONE, field: 1'b0, index: 7'd0};
    if (idx <= 84) p = '{seg: SEG_MB, field: 1'b0, index: 7'(idx)};
    else if (idx <= 104) p = '{seg: SEG_CBF, field: 1'b0, index: 7'(idx - 85)};
    else if (idx <= 165) p = '{seg: SEG_SIG, field: 1'b0, index: 7'(idx - 105)};
    else if (idx <= 226) p = '{seg: SEG_LAST, field: 1'b0, index: 7'(idx - 166)};
    else if (idx <= 275) p = '{seg: SEG_ABS, field: 1'b0, index: 7'(idx - 227)};
    else if (idx == 276) p = '{seg: SEG_NONE, field: 1'b0, index: 7'd0};
    else if (idx <= 337) p = '{seg: SEG_SIG, field: 1'b1, index: 7'(idx - 277)};
    else if (idx <= 398) p = '{seg: SEG_LAST, field: 1'b1, index: 7'(idx - 338)};
    else if (idx <= 401) p = '{seg: SEG_MB, field: 1'b0, index: 7'(idx - 399 + 85)};
    else if (idx <= 416) p = '{seg: SEG_SIG, field: 1'b0, index: 7'(idx - 402 + 61)};
    else if (idx <= 425) p = '{seg: SEG_LAST, field: 1'b0, index: 7'(idx - 417 + 61)};
    else if (idx <= 435) p = '{seg: SEG_ABS, field: 1'b0, index: 7'(idx - 426 + 49)};
    else if (idx <= 450) p = '{seg: SEG_SIG, field: 1'b1, index: 7'(idx - 436 + 61)};
    else if (idx <= 459) p = '{seg: SEG_LAST, field: 1'b1, index: 7'(idx - 451 + 61)};
    return p;
  endfunction

  logic [ MB_CTX-1:0][ STATE_W-1:0]              seg_mb;
  logic [CBF_CTX-1:0][ STATE_W-1:0]              seg_cbf;
  logic [        1:0][ SIG_CTX-1:0][STATE_W-1:0] seg_sig;
  logic [        1:0][LAST_CTX-1:0][STATE_W-1:0] seg_last;
  logic [ABS_CTX-1:0][ STATE_W-1:0]              seg_abs;

  // ==========================================================================
  // Response write-back
  // ==========================================================================
  // Contexts that the request in flight updates
  typedef struct packed {
    logic     w1;
    ctx_idx_t idx1;
    logic     w2_if0;
    ctx_idx_t idx2_if0;
    logic     w2_if1;
    ctx_idx_t idx2_if1;
  } updates_t;

  // Each helper reads a few fields of a bin or request
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic updates(input bin_t b);
    return b.valid && (b.kind == BIN_DECISION);
  endfunction

  function automatic updates_t updates_of(input req_t r);
    updates_t u;
    u.w1       = updates(r.bin1);
    u.idx1     = r.bin1.idx;
    u.w2_if0   = updates(r.bin2_if0);
    u.idx2_if0 = r.bin2_if0.idx;
    u.w2_if1   = updates(r.bin2_if1);
    u.idx2_if1 = r.bin2_if1.idx;
    return u;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  updates_t fired_q;
  updates_t mb_upd;
  updates_t res_upd;
  logic     wr1_en;
  logic     wr2_en;
  ctx_idx_t wr1_idx;
  ctx_idx_t wr2_idx;

  assign mb_upd  = updates_of(mb_cur);
  assign res_upd = updates_of(res_cur);
  assign wr1_en  = rsp_valid && fired_q.w1;
  assign wr2_en  = rsp_valid && rsp_two && (rsp_bin1 ? fired_q.w2_if1 : fired_q.w2_if0);
  assign wr1_idx = fired_q.idx1;
  assign wr2_idx = rsp_bin1 ? fired_q.idx2_if1 : fired_q.idx2_if0;

  always_ff @(posedge clk) begin
    if (!rst_n) fired_q <= '0;
    else if (mb_fire) fired_q <= mb_upd;
    else if (res_fire) fired_q <= res_upd;
  end

  // Initialization rows, then the response. Bin 2 writes last, so it wins
  // when both bins used one context.
  localparam int unsigned WRITES = 10;

  place_t     [WRITES-1:0] wr_place;
  logic       [WRITES-1:0] wr_en;
  ctx_state_t [WRITES-1:0] wr_state;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      wr_place[k] = locate({init_row, 3'(k)});
      wr_en[k]    = init_valid;
      wr_state[k] = init_state[k];
    end
    wr_place[8] = locate(wr1_idx);
    wr_en[8]    = wr1_en;
    wr_state[8] = rsp_state1;
    wr_place[9] = locate(wr2_idx);
    wr_en[9]    = wr2_en;
    wr_state[9] = rsp_state2;
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITES; w++) begin
      if (wr_en[w]) begin
        unique case (wr_place[w].seg)
          SEG_MB:   seg_mb[wr_place[w].index] <= wr_state[w];
          SEG_CBF:  seg_cbf[wr_place[w].index[4:0]] <= wr_state[w];
          SEG_SIG:  seg_sig[wr_place[w].field][wr_place[w].index] <= wr_state[w];
          SEG_LAST: seg_last[wr_place[w].field][wr_place[w].index] <= wr_state[w];
          SEG_ABS:  seg_abs[wr_place[w].index] <= wr_state[w];
          default:  ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Residual view
  // ==========================================================================
  logic [VIEW_SIG-1:0][STATE_W-1:0] view_sig;
  logic [VIEW_SIG-1:0][STATE_W-1:0] view_last;
  logic [VIEW_ABS-1:0][STATE_W-1:0] view_abs;

  always_comb begin
    logic [6:0] sig_base;
    logic [6:0] abs_base;
    sig_base = SIG_SEG_BASE[view_cat];
    abs_base = ABS_SEG_BASE[view_cat];
    for (int i = 0; i < VIEW_SIG; i++) begin
      view_sig[i] = seg_sig[view_field][7'(sig_base+7'(i))];
      view_last[i] = (view_cat == 3'd5 && i > 8) ? seg_last[view_field][61] :
          seg_last[view_field][7'(sig_base+7'(i))];
    end
    for (int i = 0; i < VIEW_ABS; i++) begin
      view_abs[i] = seg_abs[7'(abs_base+7'(i))];
    end
  end

  // ==========================================================================
  // Reads with write-through of this cycle's response
  // ==========================================================================
  function automatic ctx_state_t write_through(input ctx_idx_t idx, input ctx_state_t stored);
    ctx_state_t value;
    value = stored;
    if (wr1_en && (idx == wr1_idx)) value = rsp_state1;
    if (wr2_en && (idx == wr2_idx)) value = rsp_state2;
    return value;
  endfunction

  // A read uses the bin's context and address, not its kind
  /* verilator lint_off UNUSEDSIGNAL */
  // Second bins of the macroblock layer are intra mode bins, ctxIdx 68 or 69
  function automatic ctx_state_t read_ipred(input bin_t b);
    return write_through(b.idx, b.idx[0] ? seg_mb[69] : seg_mb[68]);
  endfunction

  function automatic ctx_state_t read_mb(input bin_t b);
    return write_through(b.idx, seg_mb[b.rd.addr]);
  endfunction

  function automatic ctx_state_t read_res(input bin_t b);
    ctx_state_t value;
    unique case (b.rd.seg)
      RD_CBF:  value = seg_cbf[b.rd.addr[4:0]];
      RD_SIG:  value = view_sig[b.rd.addr[3:0]];
      RD_LAST: value = view_last[b.rd.addr[3:0]];
      RD_ABS:  value = view_abs[b.rd.addr[3:0]];
      default: value = '0;
    endcase
    return write_through(b.idx, value);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Cache registers
  // ==========================================================================
  // Forward flags: the slot's context is bin 1 (f1) or bin 2 (f2) of the
  // request in flight, so the engine's new state replaces the value read.
  typedef struct packed {
    ctx_state_t state;
    logic       f1;
    logic       f2;
  } slot_t;

  typedef struct packed {
    slot_t s1;
    slot_t s2_if0;
    slot_t s2_if1;
  } cand_t;

  function automatic slot_t fill_slot(input ctx_idx_t idx, input ctx_state_t value,
                                      input updates_t cur, input logic bin1_value);
    slot_t s;
    s.state = value;
    s.f1 = cur.w1 && (idx == cur.idx1);
    s.f2    = bin1_value ? (cur.w2_if1 && (idx == cur.idx2_if1)) :
        (cur.w2_if0 && (idx == cur.idx2_if0));
    return s;
  endfunction

  function automatic ctx_state_t take(input slot_t s, input ctx_state_t r1, input ctx_state_t r2);
    return s.f2 ? r2 : (s.f1 ? r1 : s.state);
  endfunction

  cand_t [3:0] mb_cand_q;
  cand_t       mb_hold_q;
  logic        mb_pend_q;
  cand_t [3:0] res_cand_q;
  cand_t       res_hold_q;
  logic        res_pend_q;

  cand_t [3:0] mb_fill;
  cand_t [3:0] res_fill;
  cand_t       mb_now;
  cand_t       res_now;
  logic  [1:0] res_outcome;

  always_comb begin
    for (int o = 0; o < 4; o++) begin
      mb_fill[o]    = '0;
      mb_fill[o].s1 = fill_slot(mb_next[o].bin1.idx, read_mb(mb_next[o].bin1), mb_upd, o[0]);
      if (!SMALL) begin
        mb_fill[o].s2_if0 =
            fill_slot(mb_next[o].bin2_if0.idx, read_ipred(mb_next[o].bin2_if0), mb_upd, o[0]);
        mb_fill[o].s2_if1 =
            fill_slot(mb_next[o].bin2_if1.idx, read_ipred(mb_next[o].bin2_if1), mb_upd, o[0]);
      end
    end
    for (int o = 0; o < 4; o++) begin
      res_fill[o] = '0;
      res_fill[o].s1 = fill_slot(res_next[o].bin1.idx, read_res(res_next[o].bin1), res_upd, o[0]);
      if (!SMALL) begin
        res_fill[o].s2_if0 =
            fill_slot(res_next[o].bin2_if0.idx, read_res(res_next[o].bin2_if0), res_upd, o[0]);
        res_fill[o].s2_if1 =
            fill_slot(res_next[o].bin2_if1.idx, read_res(res_next[o].bin2_if1), res_upd, o[0]);
      end
    end
  end

  // Values of the current request, forwarded from the response
  assign res_outcome = {rsp_two && rsp_bin2, rsp_bin1};

  always_comb begin
    cand_t c;
    c = mb_cand_q[res_outcome];
    mb_now = mb_hold_q;
    if (mb_pend_q) begin
      mb_now = '0;
      mb_now.s1.state = take(c.s1, rsp_state1, rsp_state2);
      mb_now.s2_if0.state = take(c.s2_if0, rsp_state1, rsp_state2);
      mb_now.s2_if1.state = take(c.s2_if1, rsp_state1, rsp_state2);
    end
    c = res_cand_q[res_outcome];
    res_now = res_hold_q;
    if (res_pend_q) begin
      res_now = '0;
      res_now.s1.state = take(c.s1, rsp_state1, rsp_state2);
      res_now.s2_if0.state = take(c.s2_if0, rsp_state1, rsp_state2);
      res_now.s2_if1.state = take(c.s2_if1, rsp_state1, rsp_state2);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mb_pend_q  <= 1'b0;
      res_pend_q <= 1'b0;
      mb_cand_q  <= '0;
      mb_hold_q  <= '0;
      res_cand_q <= '0;
      res_hold_q <= '0;
    end else begin
      mb_pend_q  <= mb_fire;
      res_pend_q <= res_fire;
      // Not fired: a stalled request keeps its values, otherwise the
      // sequencer advanced to candidate 0 without a bin.
      if (mb_fire) mb_cand_q <= mb_fill;
      else if (mb_hold) mb_hold_q <= mb_now;
      else mb_hold_q <= mb_fill[0];
      if (res_fire) res_cand_q <= res_fill;
      else if (res_hold) res_hold_q <= res_now;
      else res_hold_q <= res_fill[0];
    end
  end

  assign req_state1     = res_active ? res_now.s1.state : mb_now.s1.state;
  assign req_state2_if0 = res_active ? res_now.s2_if0.state : mb_now.s2_if0.state;
  assign req_state2_if1 = res_active ? res_now.s2_if1.state : mb_now.s2_if1.state;

endmodule
