// ============================================================================
// ids_cabac_mbrec.sv : macroblock-layer syntax values from the bins
// ============================================================================

// Each response's bin and the state it was decoded in give the syntax value
// that the bin completes, written into the record as the response arrives.
module ids_cabac_mbrec
  import ids_pkg::*;
  import ids_cabac_mb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Macroblock and slice
    input logic                        start,
    input logic        [MB_ADDR_W-1:0] mb_addr,
    input logic                        field,
    input slice_type_e                 slice_type,
    input logic                        mbaff,
    input logic        [          4:0] num_ref_l0_minus1,
    input logic        [          4:0] num_ref_l1_minus1,

    // Bin of the response and the state it was decoded in
    input logic    update,
    input mstate_t fired,
    input logic    rsp_bin1,

    // Second bin of a paired request, intra prediction modes only
    input logic    update2,
    // Intra mode bins read the phase, block, count and value only
    /* verilator lint_off UNUSEDSIGNAL */
    input mstate_t fired2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    rsp_bin2,

    // Record after this cycle's bin
    output mb_syntax_t                       rec_d,
    output logic       [1:0][15:0][1:0][6:0] abs_d,
    output logic                             eos_d,
    output logic                             qpd_nz_d,

    // Events
    output logic field_dec,
    output logic res_start,
    output logic pcm_start,
    output logic err_syntax
);

  // ==========================================================================
  // Record registers
  // ==========================================================================
  mb_syntax_t                       rec_q;
  logic       [1:0][15:0][1:0][6:0] abs_q;
  logic                             eos_q;
  logic                             qpd_nz_q;

  logic                             is_p;
  logic                             is_b;
  logic       [5:0]                 intra_base;

  assign is_p = (slice_type == SLICE_P);
  assign is_b = (slice_type == SLICE_B);
  assign intra_base = is_b ? 6'd23 : (is_p ? 6'd5 : 6'd0);

  // Field macroblocks of MBAFF address twice the list entries
  logic [1:0] ref_max_field;
  assign ref_max_field = {2{mbaff && rec_q.field}};

  // ==========================================================================
  // Update from the bin of the response
  // ==========================================================================
  logic ref_err;
  logic qpd_err;
  logic mvd_err;

  // The fired state's mb_type suffix flag only steers the sequencer
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    mstate_t        s;
    logic           b;
    logic    [15:0] blocks;
    logic    [ 3:0] quads;
    logic    [ 4:0] t;
    logic    [ 5:0] ref_max;
    logic    [15:0] magnitude;
    logic    [15:0] value;
    logic    [ 3:0] sub_type;

    rec_d     = rec_q;
    abs_d     = abs_q;
    eos_d     = eos_q;
    qpd_nz_d  = qpd_nz_q;
    field_dec = 1'b0;
    res_start = 1'b0;
    pcm_start = 1'b0;
    ref_err   = 1'b0;
    qpd_err   = 1'b0;
    mvd_err   = 1'b0;
    s         = fired;
    b         = rsp_bin1;
    blocks    = covered_blocks(rec_q.part, s.part, rec_q.sub_part[s.part], s.sub);
    quads     = part_quads(rec_q.part, s.part);
    t         = '0;
    sub_type  = '0;
    magnitude = s.val;
    value     = b ? -magnitude : magnitude;
    ref_max   = {s.lst ? num_ref_l1_minus1 : num_ref_l0_minus1, ref_max_field[s.lst]};
    if (!ref_max_field[s.lst]) ref_max = {1'b0, ref_max[5:1]};

    if (update) begin
      unique case (s.phase)
        M_SKIP: begin
          if (b) begin
            rec_d.mb_class  = is_b ? MBC_B_SKIP : MBC_P_SKIP;
            rec_d.part      = PART_16X16;
            rec_d.part_pred = {4{is_b ? PRED_DIRECT : PRED_L0}};
            qpd_nz_d        = 1'b0;
          end
        end
        M_FIELD: begin
          rec_d.field = b;
          field_dec   = 1'b1;
        end
        M_TI0: begin
          if (!b) begin
            rec_d.mb_class = MBC_I_NXN;
            rec_d.mb_type  = intra_base;
          end
        end
        M_TIT: begin
          if (b) begin
            rec_d.mb_class = MBC_I_PCM;
            rec_d.mb_type  = intra_base + 6'd25;
            rec_d.cbp      = 6'h2f;
            qpd_nz_d       = 1'b0;
            pcm_start      = 1'b1;
          end
        end
        M_TIP1: begin
          rec_d.mb_class = MBC_I_16X16;
          rec_d.mb_type  = intra_base + 6'd1 + 6'({s.val[4], b}) + 6'({s.val[2:1], 2'b00}) +
              (s.val[0] ? 6'd12 : 6'd0);
          rec_d.i16_mode = {s.val[4], b};
          rec_d.cbp = {s.val[2:1], s.val[0] ? 4'hf : 4'h0};
        end
        M_TP2: begin
          rec_d.mb_class  = MBC_INTER;
          rec_d.mb_type   = s.val[0] ? (b ? 6'd1 : 6'd2) : (b ? 6'd3 : 6'd0);
          rec_d.part      = s.val[0] ? (b ? PART_16X8 : PART_8X16) : (b ? PART_8X8 : PART_16X16);
          rec_d.part_pred = {4{PRED_L0}};
        end
        M_TB0:  if (!b) rec_d = set_b_type(rec_q, 5'd0);
        M_TB2S: rec_d = set_b_type(rec_q, b ? 5'd2 : 5'd1);
        M_TBB: begin
          t = 5'({s.val[2:0], b});
          if (s.cnt == 6'd3) begin
            if (t < 5'd8) rec_d = set_b_type(rec_q, t + 5'd3);
            else if (t == 5'd14) rec_d = set_b_type(rec_q, 5'd11);
            else if (t == 5'd15) rec_d = set_b_type(rec_q, 5'd22);
          end
        end
        M_TBX:  rec_d = set_b_type(rec_q, 5'({s.val[3:0], b}) - 5'd4);

        // Sub-macroblock types
        M_SP0, M_SP1, M_SP2: begin
          if ((s.phase == M_SP0) && b) sub_type = 4'd0;
          else if ((s.phase == M_SP1) && !b) sub_type = 4'd1;
          else if (s.phase == M_SP2) sub_type = b ? 4'd2 : 4'd3;
          else sub_type = 4'd15;
          if (sub_type != 4'd15) begin
            rec_d.sub_part[s.part]  = sub_type[1:0];
            rec_d.part_pred[s.part] = PRED_L0;
          end
        end
        M_SB0, M_SBL, M_SB4, M_SB6: begin
          unique case (s.phase)
            M_SB0:   sub_type = b ? 4'd15 : 4'd0;
            M_SBL:   sub_type = b ? 4'd2 : 4'd1;
            M_SB4:   sub_type = b ? 4'd12 : 4'd11;
            default: sub_type = 4'(s.val) + 4'(b);
          endcase
          if (sub_type != 4'd15) begin
            rec_d.sub_part[s.part]  = b_sub_part(sub_type);
            rec_d.part_pred[s.part] = b_sub_pred(sub_type);
          end
        end

        // Motion
        M_REF: begin
          if (b) begin
            if (s.cnt >= ref_max) ref_err = 1'b1;
          end else begin
            for (int q = 0; q < 4; q++) begin
              if (quads[q]) rec_d.ref_idx[s.lst][q] = REF_IDX_W'(s.cnt);
            end
          end
        end
        M_MSU: if (b && (s.k >= 5'(MVD_SUFFIX_MAX))) mvd_err = 1'b1;
        M_MSGN: begin
          for (int i = 0; i < 16; i++) begin
            if (blocks[i]) begin
              rec_d.mvd[s.lst][i][s.comp] = value;
              abs_d[s.lst][i][s.comp]     = (magnitude > 16'd127) ? 7'd127 : magnitude[6:0];
            end
          end
        end

        // Intra modes
        M_T8I, M_T8P: rec_d.transform_8x8 = b;
        M_IPF: if (b) rec_d.prev_intra_flag[s.blk] = 1'b1;
        M_IPR: if (s.cnt == 6'd2) rec_d.rem_intra_mode[s.blk] = {b, s.val[1:0]};
        M_CHR0: if (!b) rec_d.chroma_mode = 2'd0;
        M_CHR1: if (!b) rec_d.chroma_mode = 2'd1;
        M_CHR2: rec_d.chroma_mode = b ? 2'd3 : 2'd2;

        // Pattern and QP
        M_CBPC0: if (!b) rec_d.cbp = {2'd0, s.val[3:0]};
        M_CBPC1: rec_d.cbp = {b ? 2'd2 : 2'd1, s.val[3:0]};
        M_QPD: begin
          if (b) begin
            if (s.cnt >= 6'(QPD_MAX)) qpd_err = 1'b1;
          end else begin
            rec_d.qp_delta = s.cnt[0] ? 7'((s.cnt + 6'd1) >> 1) : -7'(s.cnt >> 1);
            qpd_nz_d       = s.cnt != 6'd0;
            qpd_err        = (s.cnt == 6'd51);
            res_start      = 1'b1;
          end
        end
        M_EOS:   eos_d = b;
        default: ;
      endcase
    end

    // The second bin of a pair is an intra prediction mode bin
    if (update2) begin
      if ((fired2.phase == M_IPF) && rsp_bin2) rec_d.prev_intra_flag[fired2.blk] = 1'b1;
      if ((fired2.phase == M_IPR) && (fired2.cnt == 6'd2))
        rec_d.rem_intra_mode[fired2.blk] = {rsp_bin2, fired2.val[1:0]};
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      rec_q    <= '0;
      abs_q    <= '0;
      eos_q    <= 1'b0;
      qpd_nz_q <= 1'b0;
    end else if (start) begin
      rec_q         <= '0;
      rec_q.mb_addr <= mb_addr;
      rec_q.field   <= field;
      abs_q         <= '0;
      eos_q         <= 1'b0;
      qpd_nz_q      <= 1'b0;
    end else begin
      rec_q    <= rec_d;
      abs_q    <= abs_d;
      eos_q    <= eos_d;
      qpd_nz_q <= qpd_nz_d;
    end
  end

  assign err_syntax = ref_err || qpd_err || mvd_err;

endmodule
