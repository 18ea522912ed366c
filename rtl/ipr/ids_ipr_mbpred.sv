// ============================================================================
// ids_ipr_mbpred.sv : Intra 16x16 and chroma prediction of one 4x4 block
// ============================================================================

module ids_ipr_mbpred
  import ids_pkg::*;
#(
    localparam int unsigned PLANE_W = 20,
    localparam int unsigned SLOPE_W = 14
) (
    input  logic     [  BLK_W-1:0]           blk,
    input  logic     [        1:0]           i16_mode,
    input  logic     [        1:0]           chroma_mode,
    input  logic     [       15:0][7:0]      nb_top,
    input  logic     [       15:0][7:0]      nb_left,
    input  logic     [        1:0][7:0][7:0] nb_top_c,
    input  logic     [        1:0][7:0][7:0] nb_left_c,
    input  logic     [        7:0]           dc16,
    input  logic     [        1:0][3:0][7:0] dc_c,
    input  logic     [PLANE_W-1:0]           plane_start,
    input  logic     [SLOPE_W-1:0]           plane_b,
    input  logic     [SLOPE_W-1:0]           plane_c,
    input  logic     [PLANE_W-1:0]           plane_b3,
    input  logic     [PLANE_W-1:0]           plane_c3,
    output blk_pix_t                         pred
);

  // ==========================================================================
  // Mode numbers
  // ==========================================================================
  localparam logic [1:0] I16_V = 2'd0;
  localparam logic [1:0] I16_H = 2'd1;
  localparam logic [1:0] I16_DC = 2'd2;
  localparam logic [1:0] CHROMA_DC = 2'd0;
  localparam logic [1:0] CHROMA_H = 2'd1;
  localparam logic [1:0] CHROMA_V = 2'd2;

  // ==========================================================================
  // Plane samples
  // ==========================================================================
  logic     [3:0][PLANE_W-1:0] step_x;
  logic     [3:0][PLANE_W-1:0] step_y;
  blk_pix_t                    plane;

  assign step_x = {
    plane_b3, PLANE_W'(signed'(plane_b)) << 1, PLANE_W'(signed'(plane_b)), PLANE_W'(0)
  };
  assign step_y = {
    plane_c3, PLANE_W'(signed'(plane_c)) << 1, PLANE_W'(signed'(plane_c)), PLANE_W'(0)
  };

  always_comb begin
    logic signed [PLANE_W-1:0] value;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) begin
        value = signed'(plane_start + step_x[i] + step_y[j]) >>> 5;
        if (value < 0) plane[j*4+i] = 8'd0;
        else if (value > 255) plane[j*4+i] = 8'd255;
        else plane[j*4+i] = value[7:0];
      end
    end
  end

  // ==========================================================================
  // Mode selection
  // ==========================================================================
  logic       chroma;
  logic       comp;
  logic [1:0] bx;
  logic [1:0] by;

  assign chroma = blk[4];
  assign comp   = blk[2];
  assign bx     = chroma ? {1'b0, blk[0]} : {blk[2], blk[0]};
  assign by     = chroma ? {1'b0, blk[1]} : {blk[3], blk[1]};

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) begin
        if (!chroma) begin
          case (i16_mode)
            I16_V:   pred[j*4+i] = nb_top[4'({bx, 2'(i)})];
            I16_H:   pred[j*4+i] = nb_left[4'({by, 2'(j)})];
            I16_DC:  pred[j*4+i] = dc16;
            default: pred[j*4+i] = plane[j*4+i];
          endcase
        end else begin
          case (chroma_mode)
            CHROMA_DC: pred[j*4+i] = dc_c[comp][blk[1:0]];
            CHROMA_H:  pred[j*4+i] = nb_left_c[comp][3'({by[0], 2'(j)})];
            CHROMA_V:  pred[j*4+i] = nb_top_c[comp][3'({bx[0], 2'(i)})];
            default:   pred[j*4+i] = plane[j*4+i];
          endcase
        end
      end
    end
  end

endmodule
