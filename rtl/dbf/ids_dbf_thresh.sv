// ============================================================================
// ids_dbf_thresh.sv : alpha, beta and tC0 of an edge from both QPs
// ============================================================================

module ids_dbf_thresh (
    input  logic        [5:0]      qp_p,
    input  logic        [5:0]      qp_q,
    input  logic                   chroma,
    input  logic signed [4:0]      chroma_offset,
    input  logic signed [4:0]      offset_a,
    input  logic signed [4:0]      offset_b,
    output logic        [7:0]      alpha,
    output logic        [4:0]      beta,
    output logic        [2:0][4:0] tc0
);

  // ==========================================================================
  // Constant tables of ITU-T H.264, clause 8.7.2.2
  // ==========================================================================
  function automatic logic [5:0] chroma_qp(input logic [5:0] qpi);
    case (qpi)
      6'd30:                      return 6'd29;
      6'd31:                      return 6'd30;
      6'd32:                      return 6'd31;
      6'd33, 6'd34:               return 6'd32;
      6'd35:                      return 6'd33;
      6'd36, 6'd37:               return 6'd34;
      6'd38, 6'd39:               return 6'd35;
      6'd40, 6'd41:               return 6'd36;
      6'd42, 6'd43, 6'd44:        return 6'd37;
      6'd45, 6'd46, 6'd47:        return 6'd38;
      6'd48, 6'd49, 6'd50, 6'd51: return 6'd39;
      default:                    return qpi;
    endcase
  endfunction

  function automatic logic [7:0] alpha_of(input logic [5:0] index);
    case (index)
      6'd16, 6'd17: return 8'd4;
      6'd18:        return 8'd5;
      6'd19:        return 8'd6;
      6'd20:        return 8'd7;
      6'd21:        return 8'd8;
      6'd22:        return 8'd9;
      6'd23:        return 8'd10;
      6'd24:        return 8'd12;
      6'd25:        return 8'd13;
      6'd26:        return 8'd15;
      6'd27:        return 8'd17;
      6'd28:        return 8'd20;
      6'd29:        return 8'd22;
      6'd30:        return 8'd25;
      6'd31:        return 8'd28;
      6'd32:        return 8'd32;
      6'd33:        return 8'd36;
      6'd34:        return 8'd40;
      6'd35:        return 8'd45;
      6'd36:        return 8'd50;
      6'd37:        return 8'd56;
      6'd38:        return 8'd63;
      6'd39:        return 8'd71;
      6'd40:        return 8'd80;
      6'd41:        return 8'd90;
      6'd42:        return 8'd101;
      6'd43:        return 8'd113;
      6'd44:        return 8'd127;
      6'd45:        return 8'd144;
      6'd46:        return 8'd162;
      6'd47:        return 8'd182;
      6'd48:        return 8'd203;
      6'd49:        return 8'd226;
      6'd50, 6'd51: return 8'd255;
      default:      return 8'd0;
    endcase
  endfunction

  function automatic logic [4:0] beta_of(input logic [5:0] index);
    case (index)
      6'd16, 6'd17, 6'd18:        return 5'd2;
      6'd19, 6'd20, 6'd21, 6'd22: return 5'd3;
      6'd23, 6'd24, 6'd25:        return 5'd4;
      6'd26, 6'd27:               return 5'd6;
      6'd28, 6'd29:               return 5'd7;
      6'd30, 6'd31:               return 5'd8;
      6'd32, 6'd33:               return 5'd9;
      6'd34, 6'd35:               return 5'd10;
      6'd36, 6'd37:               return 5'd11;
      6'd38, 6'd39:               return 5'd12;
      6'd40, 6'd41:               return 5'd13;
      6'd42, 6'd43:               return 5'd14;
      6'd44, 6'd45:               return 5'd15;
      6'd46, 6'd47:               return 5'd16;
      6'd48, 6'd49:               return 5'd17;
      6'd50, 6'd51:               return 5'd18;
      default:                    return 5'd0;
    endcase
  endfunction

  // Entries for bS 1, 2 and 3, bS 1 in the lowest field
  function automatic logic [2:0][4:0] tc0_of(input logic [5:0] index);
    case (index)
      6'd17, 6'd18, 6'd19, 6'd20: return {5'd1, 5'd0, 5'd0};
      6'd21, 6'd22:               return {5'd1, 5'd1, 5'd0};
      6'd23, 6'd24, 6'd25, 6'd26: return {5'd1, 5'd1, 5'd1};
      6'd27, 6'd28, 6'd29, 6'd30: return {5'd2, 5'd1, 5'd1};
      6'd31, 6'd32:               return {5'd3, 5'd2, 5'd1};
      6'd33:                      return {5'd3, 5'd2, 5'd2};
      6'd34:                      return {5'd4, 5'd2, 5'd2};
      6'd35, 6'd36:               return {5'd4, 5'd3, 5'd2};
      6'd37:                      return {5'd5, 5'd3, 5'd3};
      6'd38, 6'd39:               return {5'd6, 5'd4, 5'd3};
      6'd40:                      return {5'd7, 5'd5, 5'd4};
      6'd41:                      return {5'd8, 5'd5, 5'd4};
      6'd42:                      return {5'd9, 5'd6, 5'd4};
      6'd43:                      return {5'd10, 5'd7, 5'd5};
      6'd44:                      return {5'd11, 5'd8, 5'd6};
      6'd45:                      return {5'd13, 5'd8, 5'd6};
      6'd46:                      return {5'd14, 5'd10, 5'd7};
      6'd47:                      return {5'd16, 5'd11, 5'd8};
      6'd48:                      return {5'd18, 5'd12, 5'd9};
      6'd49:                      return {5'd20, 5'd13, 5'd10};
      6'd50:                      return {5'd23, 5'd15, 5'd11};
      6'd51:                      return {5'd25, 5'd17, 5'd13};
      default:                    return '0;
    endcase
  endfunction

  // ==========================================================================
  // Indices
  // ==========================================================================
  function automatic logic [5:0] clip_qp(input logic signed [7:0] v);
    if (v < 0) return 6'd0;
    if (v > 51) return 6'd51;
    return v[5:0];
  endfunction

  logic [5:0] qp_pc;
  logic [5:0] qp_qc;
  logic [5:0] qp_avg;
  logic [5:0] index_a;
  logic [5:0] index_b;

  assign qp_pc   = chroma ? chroma_qp(clip_qp(8'(qp_p) + 8'(chroma_offset))) : qp_p;
  assign qp_qc   = chroma ? chroma_qp(clip_qp(8'(qp_q) + 8'(chroma_offset))) : qp_q;
  assign qp_avg  = 6'((7'(qp_pc) + 7'(qp_qc) + 7'd1) >> 1);
  assign index_a = clip_qp(8'(qp_avg) + 8'(offset_a));
  assign index_b = clip_qp(8'(qp_avg) + 8'(offset_b));
  assign alpha   = alpha_of(index_a);
  assign beta    = beta_of(index_b);
  assign tc0     = tc0_of(index_a);

endmodule
