// ============================================================================
// ids_cabac_mb_pkg.sv : macroblock-layer state and partition tables
// ============================================================================

package ids_cabac_mb_pkg;
  import ids_pkg::*;

  // ==========================================================================
  // Macroblock-layer sequencer state
  // ==========================================================================
  typedef enum logic [5:0] {
    M_IDLE,
    M_SKIP,
    M_FIELD,
    M_FWAIT,
    M_TI0,    // I mb_type, prefix in I slices or suffix in P and B
    M_TIT,
    M_TIL,
    M_TIC0,
    M_TIC1,
    M_TIP0,
    M_TIP1,
    M_TP0,    // P mb_type
    M_TP1,
    M_TP2,
    M_TB0,    // B mb_type
    M_TB1,
    M_TB2S,
    M_TBB,
    M_TBX,
    M_SP0,    // P sub_mb_type
    M_SP1,
    M_SP2,
    M_SB0,    // B sub_mb_type
    M_SB1,
    M_SBL,
    M_SB2,
    M_SB3,
    M_SB4,
    M_SB5,
    M_SB6,
    M_PRED0,  // first ref_idx or mvd, no bin
    M_REF,
    M_MVD,
    M_MSU,
    M_MSB,
    M_MSGN,
    M_T8I,
    M_IPF,
    M_IPR,
    M_CHR0,
    M_CHR1,
    M_CHR2,
    M_CBP,
    M_CBPC0,
    M_CBPC1,
    M_T8P,
    M_QPD,
    M_RESID,
    M_PCM,
    M_EOS,
    M_DONE
  } mphase_e;

  typedef struct packed {
    mphase_e     phase;
    logic [5:0]  cnt;    // bin counter or unary value
    logic [15:0] val;    // partial value
    logic [4:0]  k;      // Exp-Golomb order of an mvd suffix
    logic        lst;    // reference list
    logic [1:0]  part;   // partition or 8x8 quadrant
    logic [1:0]  sub;    // sub-macroblock partition
    logic        comp;   // mvd component, 1 vertical
    logic [3:0]  blk;    // intra block
    logic        sfx;    // I mb_type coded as a P or B suffix
  } mstate_t;

  localparam int unsigned MVD_SUFFIX_MAX = 24;
  localparam int unsigned QPD_MAX = 52;

  // ==========================================================================
  // Partition tables
  // ==========================================================================
  // Prediction of partitions 0 and 1 for B mb_type 1..21
  function automatic logic [1:0][1:0] b_part_pred(input logic [4:0] t);
    logic [1:0][1:0] p;
    unique case (t)
      5'd1:         p = {PRED_L0, PRED_L0};
      5'd2:         p = {PRED_L1, PRED_L1};
      5'd3:         p = {PRED_BI, PRED_BI};
      5'd4, 5'd5:   p = {PRED_L0, PRED_L0};
      5'd6, 5'd7:   p = {PRED_L1, PRED_L1};
      5'd8, 5'd9:   p = {PRED_L1, PRED_L0};
      5'd10, 5'd11: p = {PRED_L0, PRED_L1};
      5'd12, 5'd13: p = {PRED_BI, PRED_L0};
      5'd14, 5'd15: p = {PRED_BI, PRED_L1};
      5'd16, 5'd17: p = {PRED_L0, PRED_BI};
      5'd18, 5'd19: p = {PRED_L1, PRED_BI};
      default:      p = {PRED_BI, PRED_BI};
    endcase
    return p;
  endfunction

  function automatic pred_dir_e b_sub_pred(input logic [3:0] t);
    unique case (t)
      4'd0:                    return PRED_DIRECT;
      4'd1, 4'd4, 4'd5, 4'd10: return PRED_L0;
      4'd2, 4'd6, 4'd7, 4'd11: return PRED_L1;
      default:                 return PRED_BI;
    endcase
  endfunction

  function automatic sub_part_e b_sub_part(input logic [3:0] t);
    unique case (t)
      4'd4, 4'd6, 4'd8:    return SUB_8X4;
      4'd5, 4'd7, 4'd9:    return SUB_4X8;
      4'd10, 4'd11, 4'd12: return SUB_4X4;
      default:             return SUB_8X8;
    endcase
  endfunction

  function automatic logic uses_list(input logic [1:0] pred, input logic lst);
    return (pred == PRED_BI) || (pred == {1'b0, lst});
  endfunction

  function automatic logic [2:0] sub_count(input logic [1:0] sp);
    unique case (sp)
      SUB_8X8: return 3'd1;
      SUB_4X4: return 3'd4;
      default: return 3'd2;
    endcase
  endfunction

  // First 4x4 block of partition p, sub-partition s
  function automatic logic [3:0] first_block(input logic [1:0] pt, input logic [1:0] p,
                                             input logic [1:0] sp, input logic [1:0] s);
    unique case (pt)
      PART_16X16: return 4'd0;
      PART_16X8:  return p[0] ? 4'd8 : 4'd0;
      PART_8X16:  return p[0] ? 4'd4 : 4'd0;
      default: begin
        unique case (sp)
          SUB_8X8: return {p, 2'd0};
          SUB_8X4: return {p, s[0], 1'b0};
          SUB_4X8: return {p, 1'b0, s[0]};
          default: return {p, s};
        endcase
      end
    endcase
  endfunction

  // 4x4 blocks covered by partition p, sub-partition s
  function automatic logic [15:0] covered_blocks(input logic [1:0] pt, input logic [1:0] p,
                                                 input logic [1:0] sp, input logic [1:0] s);
    unique case (pt)
      PART_16X16: return 16'hffff;
      PART_16X8:  return p[0] ? 16'hff00 : 16'h00ff;
      PART_8X16:  return p[0] ? 16'hf0f0 : 16'h0f0f;
      default: begin
        unique case (sp)
          SUB_8X8: return 16'h000f << {p, 2'd0};
          SUB_8X4: return 16'h0003 << {p, s[0], 1'b0};
          SUB_4X8: return 16'h0005 << {p, 1'b0, s[0]};
          default: return 16'h0001 << {p, s};
        endcase
      end
    endcase
  endfunction

  // 8x8 quadrants that a non-8x8 partition covers
  function automatic logic [3:0] part_quads(input logic [1:0] pt, input logic [1:0] p);
    unique case (pt)
      PART_16X16: return 4'b1111;
      PART_16X8:  return p[0] ? 4'b1100 : 4'b0011;
      PART_8X16:  return p[0] ? 4'b1010 : 4'b0101;
      default:    return 4'b0001 << p;
    endcase
  endfunction

  function automatic logic [3:0] left_blk(input logic [3:0] b);
    logic [1:0] x;
    x = {b[2], b[0]} - 2'd1;
    return {b[3], x[1], b[1], x[0]};
  endfunction

  function automatic logic [3:0] up_blk(input logic [3:0] b);
    logic [1:0] y;
    y = {b[3], b[1]} - 2'd1;
    return {y[1], b[2], y[0], b[0]};
  endfunction

  function automatic mb_syntax_t set_b_type(input mb_syntax_t r, input logic [4:0] t);
    mb_syntax_t            n;
    logic       [1:0][1:0] pp;
    n          = r;
    n.mb_class = MBC_INTER;
    n.mb_type  = 6'(t);
    pp         = b_part_pred(t);
    if (t == 5'd0) begin
      n.part      = PART_16X16;
      n.part_pred = {4{PRED_DIRECT}};
    end else if (t < 5'd4) begin
      n.part      = PART_16X16;
      n.part_pred = {4{pp[0]}};
    end else if (t == 5'd22) begin
      n.part = PART_8X8;
    end else if (t[0]) begin
      n.part      = PART_8X16;
      n.part_pred = {pp[1], pp[0], pp[1], pp[0]};
    end else begin
      n.part      = PART_16X8;
      n.part_pred = {pp[1], pp[1], pp[0], pp[0]};
    end
    return n;
  endfunction

  // ==========================================================================
  // Sequencer steps shared by the request look-ahead
  // ==========================================================================
  function automatic mstate_t goto(input mphase_e phase);
    mstate_t n;
    n       = '0;
    n.phase = phase;
    return n;
  endfunction

  function automatic mstate_t ipred_next(input logic [3:0] from, input logic transform_8x8);
    mstate_t    n;
    logic [4:0] blk;
    blk = {1'b0, from} + (transform_8x8 ? 5'd4 : 5'd1);
    if (blk[4]) return goto(M_CHR0);
    n     = goto(M_IPF);
    n.blk = blk[3:0];
    return n;
  endfunction

  function automatic logic ipred_phase(input mphase_e phase);
    return (phase == M_IPF) || (phase == M_IPR);
  endfunction

  function automatic mstate_t step_ipred(input mstate_t s, input logic b,
                                         input logic transform_8x8);
    mstate_t n;
    n = s;
    if (s.phase == M_IPF) begin
      if (b) n = ipred_next(s.blk, transform_8x8);
      else begin
        n.phase = M_IPR;
        n.cnt   = '0;
        n.val   = '0;
      end
    end else if (s.phase == M_IPR) begin
      if (s.cnt == 6'd2) n = ipred_next(s.blk, transform_8x8);
      else begin
        n.val[4'(s.cnt[1:0])] = b;
        n.cnt                 = s.cnt + 6'd1;
      end
    end
    return n;
  endfunction

endpackage
