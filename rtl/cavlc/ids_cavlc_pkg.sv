// ============================================================================
// ids_cavlc_pkg.sv : CAVLC element decoders and pipeline types
// ============================================================================

package ids_cavlc_pkg;

  import ids_pkg::*;

  // ==========================================================================
  // Window decoders (bit 63 of the window is the next bit)
  // ==========================================================================
  localparam int unsigned LZ_W = 7;

  // Leading zeros of 16 bits, 16 for none. Nibbles first, so that the
  // count is a tree and not a chain through every bit.
  function automatic logic [4:0] lzc16(input logic [15:0] bits);
    logic [3:0]      any;
    logic [3:0][1:0] lead;
    for (int n = 0; n < 4; n++) begin
      any[n]  = (bits[4*n+:4] != '0);
      lead[n] = bits[4*n+3] ? 2'd0 : bits[4*n+2] ? 2'd1 : bits[4*n+1] ? 2'd2 : 2'd3;
    end
    if (any[3]) return {3'd0, lead[3]};
    if (any[2]) return {3'd1, lead[2]};
    if (any[1]) return {3'd2, lead[1]};
    if (any[0]) return {3'd3, lead[0]};
    return 5'd16;
  endfunction

  function automatic logic [LZ_W-1:0] lzc64(input logic [63:0] win);
    logic [3:0][4:0] part;
    for (int q = 0; q < 4; q++) part[q] = lzc16(win[16*q+:16]);
    if (!part[3][4]) return {3'd0, part[3][3:0]};
    if (!part[2][4]) return {3'd1, part[2][3:0]};
    if (!part[1][4]) return {3'd2, part[1][3:0]};
    if (!part[0][4]) return {3'd3, part[0][3:0]};
    return 7'd64;
  endfunction

  // ue(v) codeNum and length. Codes of more than 16 leading zeros exceed every
  // element's range and are reported as not valid.
  typedef struct packed {
    logic        valid;
    logic [6:0]  len;
    logic [16:0] value;
  } ue_t;

  function automatic ue_t ue_decode(input logic [63:0] win);
    logic [LZ_W-1:0] lz;
    lz = lzc64(win);
    ue_decode.valid = (lz <= LZ_W'(16));
    ue_decode.len = {lz[5:0], 1'b1};
    ue_decode.value = 17'(win >> (7'd63 - {lz[5:0], 1'b0})) - 17'd1;
    if (!ue_decode.valid) begin
      ue_decode.len   = (lz > LZ_W'(63)) ? 7'd127 : {lz[5:0], 1'b1};
      ue_decode.value = '0;
    end
  endfunction

  // ue(v) length alone, for the advance. Codes past 16 leading zeros fail,
  // so their length is left undefined.
  function automatic logic [5:0] ue_length(input logic [15:0] head);
    return {lzc16(head), 1'b1};
  endfunction

  // se(v) from the ue(v) codeNum
  function automatic logic signed [17:0] se_map(input logic [16:0] k);
    se_map = k[0] ? 18'(({1'b0, k} + 18'd1) >> 1) : -18'({1'b0, k} >> 1);
  endfunction

  // ==========================================================================
  // Macroblock and sub-macroblock types (Tables 7-11, 7-13, 7-14, 7-17, 7-18)
  // ==========================================================================
  typedef struct packed {
    logic            valid;
    mb_class_e       mb_class;
    logic            i_nxn;
    logic            i16;
    logic            pcm;
    logic            direct16;    // B_Direct_16x16
    logic            is8x8;       // P_8x8, P_8x8ref0, B_8x8
    logic            ref0;        // P_8x8ref0
    part_e           part;
    logic [1:0][1:0] pred;        // pred_dir_e of partitions 0 and 1
    logic [1:0]      i16_mode;
    logic [1:0]      cbp_chroma;
    logic [3:0]      cbp_luma;
  } mbt_t;

  function automatic mbt_t intra_type(input logic [5:0] t);
    intra_type          = '0;
    intra_type.valid    = (t <= 6'd25);
    intra_type.mb_class = MBC_I_NXN;
    intra_type.part     = PART_16X16;
    if (t == 6'd0) begin
      intra_type.i_nxn = 1'b1;
    end else if (t == 6'd25) begin
      intra_type.pcm      = 1'b1;
      intra_type.mb_class = MBC_I_PCM;
    end else if (t < 6'd25) begin
      intra_type.i16 = 1'b1;
      intra_type.mb_class = MBC_I_16X16;
      intra_type.i16_mode = 2'(t - 6'd1);
      intra_type.cbp_luma = (t >= 6'd13) ? 4'hf : 4'h0;
      intra_type.cbp_chroma = (t >= 6'd21 || (t >= 6'd9 && t < 6'd13)) ? 2'd2 :
          (t >= 6'd17 || (t >= 6'd5 && t < 6'd9)) ? 2'd1 : 2'd0;
    end
  endfunction

  function automatic mbt_t p_type(input logic [5:0] t);
    if (t >= 6'd5) return intra_type(t - 6'd5);
    p_type          = '0;
    p_type.valid    = 1'b1;
    p_type.mb_class = MBC_INTER;
    p_type.pred     = {PRED_L0, PRED_L0};
    case (t[2:0])
      3'd0: p_type.part = PART_16X16;
      3'd1: p_type.part = PART_16X8;
      3'd2: p_type.part = PART_8X16;
      default: begin
        p_type.part  = PART_8X8;
        p_type.is8x8 = 1'b1;
        p_type.ref0  = (t == 6'd4);
      end
    endcase
  endfunction

  function automatic mbt_t b_type(input logic [5:0] t);
    logic [3:0] pair;
    if (t >= 6'd23) return intra_type(t - 6'd23);
    b_type          = '0;
    b_type.valid    = 1'b1;
    b_type.mb_class = MBC_INTER;
    if (t == 6'd0) begin
      b_type.direct16 = 1'b1;
      b_type.part     = PART_16X16;
      b_type.pred     = {PRED_DIRECT, PRED_DIRECT};
    end else if (t <= 6'd3) begin
      b_type.part = PART_16X16;
      b_type.pred = {2'(t - 6'd1), 2'(t - 6'd1)};
    end else if (t == 6'd22) begin
      b_type.part  = PART_8X8;
      b_type.is8x8 = 1'b1;
    end else begin
      b_type.part = t[0] ? PART_8X16 : PART_16X8;
      pair        = 4'((t - 6'd4) >> 1);
      case (pair)
        4'd0: b_type.pred = {PRED_L0, PRED_L0};
        4'd1: b_type.pred = {PRED_L1, PRED_L1};
        4'd2: b_type.pred = {PRED_L1, PRED_L0};
        4'd3: b_type.pred = {PRED_L0, PRED_L1};
        4'd4: b_type.pred = {PRED_BI, PRED_L0};
        4'd5: b_type.pred = {PRED_BI, PRED_L1};
        4'd6: b_type.pred = {PRED_L0, PRED_BI};
        4'd7: b_type.pred = {PRED_L1, PRED_BI};
        default: b_type.pred = {PRED_BI, PRED_BI};
      endcase
    end
  endfunction

  typedef struct packed {
    logic       valid;
    logic       direct;
    pred_dir_e  pred;
    sub_part_e  shape;
    logic [2:0] count;   // NumSubMbPart
  } sub_t;

  function automatic sub_t sub_type(input logic b_slice, input logic [16:0] t);
    sub_type = '0;
    if (!b_slice) begin
      sub_type.valid = (t <= 17'd3);
      sub_type.pred  = PRED_L0;
      sub_type.shape = sub_part_e'(t[1:0]);
    end else begin
      sub_type.valid = (t <= 17'd12);
      case (t[3:0])
        4'd0: begin
          sub_type.direct = 1'b1;
          sub_type.pred   = PRED_DIRECT;
          sub_type.shape  = SUB_8X8;
        end
        4'd1: {sub_type.pred, sub_type.shape} = {PRED_L0, SUB_8X8};
        4'd2: {sub_type.pred, sub_type.shape} = {PRED_L1, SUB_8X8};
        4'd3: {sub_type.pred, sub_type.shape} = {PRED_BI, SUB_8X8};
        4'd4: {sub_type.pred, sub_type.shape} = {PRED_L0, SUB_8X4};
        4'd5: {sub_type.pred, sub_type.shape} = {PRED_L0, SUB_4X8};
        4'd6: {sub_type.pred, sub_type.shape} = {PRED_L1, SUB_8X4};
        4'd7: {sub_type.pred, sub_type.shape} = {PRED_L1, SUB_4X8};
        4'd8: {sub_type.pred, sub_type.shape} = {PRED_BI, SUB_8X4};
        4'd9: {sub_type.pred, sub_type.shape} = {PRED_BI, SUB_4X8};
        4'd10: {sub_type.pred, sub_type.shape} = {PRED_L0, SUB_4X4};
        4'd11: {sub_type.pred, sub_type.shape} = {PRED_L1, SUB_4X4};
        default: {sub_type.pred, sub_type.shape} = {PRED_BI, SUB_4X4};
      endcase
    end
    case (sub_type.shape)
      SUB_8X8: sub_type.count = 3'd1;
      SUB_4X4: sub_type.count = 3'd4;
      default: sub_type.count = 3'd2;
    endcase
  endfunction

  function automatic logic uses_list(input logic [1:0] pred, input logic list);
    return (pred == PRED_BI) || (pred == (list ? PRED_L1 : PRED_L0));
  endfunction

  // 4x4 blocks of sub-partition s of quadrant q
  function automatic logic [15:0] sub_blocks(input logic [1:0] q, input sub_part_e shape,
                                             input logic [1:0] s);
    logic [3:0] quad;
    case (shape)
      SUB_8X8: quad = 4'b1111;
      SUB_8X4: quad = s[0] ? 4'b1100 : 4'b0011;
      SUB_4X8: quad = s[0] ? 4'b1010 : 4'b0101;
      default: quad = 4'b0001 << s;
    endcase
    return 16'(quad) << {q, 2'b00};
  endfunction

  // 8x8 quadrants of macroblock partition p
  function automatic logic [3:0] part_quads(input part_e part, input logic [1:0] p);
    case (part)
      PART_16X16: return 4'b1111;
      PART_16X8:  return p[0] ? 4'b1100 : 4'b0011;
      PART_8X16:  return p[0] ? 4'b1010 : 4'b0101;
      default:    return 4'b0001 << p;
    endcase
  endfunction

  function automatic logic [15:0] quad_blocks(input logic [3:0] quads);
    return {{4{quads[3]}}, {4{quads[2]}}, {4{quads[1]}}, {4{quads[0]}}};
  endfunction

  // ==========================================================================
  // Present ref_idx and mvd elements of partitions and sub-partitions
  // ==========================================================================
  // multi: per list, more than one reference index can be coded
  function automatic logic [7:0] ref_present(input logic is8x8, input logic ref0, input part_e part,
                                             input logic [1:0][1:0] pred, input sub_t [3:0] subs,
                                             input logic [1:0] multi);
    ref_present = '0;
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 4; p++) begin
        if (is8x8) begin
          ref_present[4*l+p] = multi[l] && !ref0 && !subs[p].direct &&
              uses_list(subs[p].pred, l[0]);
        end else if (p < ((part == PART_16X16) ? 1 : 2)) begin
          ref_present[4*l+p] = multi[l] && uses_list(pred[p], l[0]);
        end
      end
    end
  endfunction

  function automatic logic [31:0] mvd_present(input logic is8x8, input part_e part,
                                              input logic [1:0][1:0] pred, input sub_t [3:0] subs);
    mvd_present = '0;
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 4; p++) begin
        for (int s = 0; s < 4; s++) begin
          if (is8x8) begin
            mvd_present[16*l+4*p+s] = !subs[p].direct && uses_list(subs[p].pred, l[0]) &&
                (s < int'(subs[p].count));
          end else if (p < ((part == PART_16X16) ? 1 : 2) && s == 0) begin
            mvd_present[16*l+4*p+s] = uses_list(pred[p], l[0]);
          end
        end
      end
    end
  endfunction


  // ==========================================================================
  // Residual block steps and the neighbour context CAVLC reads
  // ==========================================================================
  typedef enum logic [1:0] {
    B_LUMA_DC,
    B_LUMA,
    B_CHROMA_DC,
    B_CHROMA_AC
  } blk_phase_e;

  // Edge coefficient counts, the part of the neighbour context nC needs
  typedef struct packed {
    logic [3:0]           a_avail;
    logic [3:0][4:0]      a_luma;
    logic [1:0][1:0]      a_chroma_avail;
    logic [1:0][1:0][4:0] a_chroma;
    logic [3:0]           b_avail;
    logic [3:0][4:0]      b_luma;
    logic [1:0][1:0]      b_chroma_avail;
    logic [1:0][1:0][4:0] b_chroma;
  } nb_counts_t;

  // The parts of the neighbour context that CAVLC uses
  typedef struct packed {
    logic       pair_a_avail;
    logic       pair_a_field;
    logic       pair_b_avail;
    logic       pair_b_field;
    nb_counts_t counts;
  } nb_use_t;

  // ==========================================================================
  // Residual pipeline: parse, level value, placement
  // ==========================================================================
  localparam int unsigned MAX_PREFIX = 32;
  localparam int unsigned SUFFIX_W = 29;
  localparam int unsigned CODE_W = 32;

  typedef enum logic [1:0] {
    E_TOKEN,
    E_LEVEL,
    E_ZEROS,
    E_RUNS
  } entry_kind_e;

  // Element group of one block, one per parse cycle
  typedef struct packed {
    entry_kind_e        kind;
    logic               last;       // the block's final group
    logic [3:0]         idx;        // index of the first level or run
    logic [4:0]         tc;
    logic [1:0]         t1;
    logic               ac;
    logic [CHUNK_W-1:0] chunk;
    logic [3:0]         zeros;      // total_zeros, or zeros left after the first run
    logic               two;        // a second level or run, or a run behind total_zeros
    logic [3:0]         zeros_two;  // zeros left after the second run
  } elem_t;

  // Level code: the window from its level_prefix on, and how to read it
  typedef struct packed {
    logic [63:0]     win;
    logic [LZ_W-1:0] prefix;
    logic [2:0]      suffix_len;
    logic            first;       // levelCode + 2 applies
  } level_raw_t;

  typedef struct packed {
    logic [CODE_W-1:0]   base;    // levelCode + 2 without the suffix
    logic [SUFFIX_W-1:0] suffix;
  } level_code_t;

  typedef struct packed {
    logic               negative;
    logic [LEVEL_W-1:0] magnitude;
    logic               sat;
  } level_val_t;

  // Parse stage output. The window is kept for the level suffixes and the
  // trailing ones signs, which the stages behind extract. For a token the
  // first level's prefix holds the coeff_token length.
  typedef struct packed {
    elem_t      elem;
    level_raw_t level;
    level_raw_t level_two;
  } entry_t;

  typedef struct packed {
    elem_t       elem;
    logic [2:0]  signs;
    level_code_t level;
    level_code_t level_two;
  } code_entry_t;

  typedef struct packed {
    elem_t      elem;
    logic [2:0] signs;
    level_val_t level;
    level_val_t level_two;
  } value_entry_t;

  // levelSuffixSize of clause 9.2.2.1
  function automatic logic [4:0] level_suffix_size(input logic [LZ_W-1:0] prefix,
                                                   input logic [2:0] suffix_len);
    if (prefix == LZ_W'(14) && suffix_len == 3'd0) return 5'd4;
    if (prefix >= LZ_W'(15)) return 5'(prefix - LZ_W'(3));
    return {2'b00, suffix_len};
  endfunction

  // suffixLength after a level. |levelVal| > 3 << (suffixLength - 1) follows
  // from level_prefix alone, because the suffix never carries levelCode past
  // the next prefix step. The + 2 of a first level matters at lengths 0 and 1.
  function automatic logic [2:0] level_suffix_next(input logic [LZ_W-1:0] prefix,
                                                   input logic [2:0] suffix_len, input logic first);
    logic grow;
    if (suffix_len == 3'd0) begin
      grow = (prefix >= LZ_W'(6)) || (first && prefix >= LZ_W'(4));
      return grow ? 3'd2 : 3'd1;
    end
    grow = (prefix >= LZ_W'(3)) || (first && suffix_len == 3'd1 && prefix == LZ_W'(2));
    return (grow && suffix_len < 3'd6) ? suffix_len + 3'd1 : suffix_len;
  endfunction

endpackage
