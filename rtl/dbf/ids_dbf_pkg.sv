// ============================================================================
// ids_dbf_pkg.sv : deblocking filter types shared by its modules
// ============================================================================

package ids_dbf_pkg;
  import ids_pkg::*;

  // Sources of a slice pointer's block
  localparam logic [1:0] SRC_CUR = 2'd0;
  localparam logic [1:0] SRC_LEFT = 2'd1;
  localparam logic [1:0] SRC_TOP = 2'd2;
  localparam logic [1:0] SRC_PAIR = 2'd3;

  localparam int unsigned NUM_BLKS = 24;
  localparam int unsigned TOP_BLKS = 12;

  // Macroblock slots of the sample banks
  localparam int unsigned MB_SLOT_W = 4;

  typedef logic [15:0][7:0] blk_t;
  typedef logic [3:0][7:0] slice_t;

  // Parameters of the four blocks along one macroblock edge
  typedef struct packed {
    logic                           field;
    logic                           intra;
    logic [5:0]                     qp_y;
    logic [SLICE_NUM_W-1:0]         slice_num;
    logic [3:0]                     coded;
    ref_id_t [1:0][1:0]             ref_id;     // [list][half]
    logic [1:0][3:0][1:0][MV_W-1:0] mv;         // [list][block][y, x]
  } edge_par_t;

  function automatic logic [4:0] luma_blk(input logic [1:0] bx, input logic [1:0] by);
    return {1'b0, by[1], bx[1], by[0], bx[0]};
  endfunction

  function automatic logic blk_coded(input logic [15:0] nonzero, input logic t8x8,
                                     input logic [3:0] blk);
    if (t8x8) return |nonzero[{blk[3:2], 2'b00}+:4];
    return nonzero[blk];
  endfunction

endpackage
