// ============================================================================
// ids_mbp_pkg.sv : macroblock parameter unit internal types
// ============================================================================

package ids_mbp_pkg;
  import ids_pkg::*;

  // ==========================================================================
  // Motion in the neighbour caches
  // ==========================================================================
  localparam int unsigned RIDX_W = 6;
  localparam logic signed [RIDX_W-1:0] REF_NA = -6'sd2;  // partition not available
  localparam logic signed [RIDX_W-1:0] REF_LNU = -6'sd1;  // list unused or intra

  typedef logic signed [RIDX_W-1:0] ridx_t;
  typedef logic [1:0][MV_W-1:0] mv_t;  // [y, x]

  typedef struct packed {
    ridx_t ref_idx;
    mv_t   mv;
  } mot_t;

  // Partition shapes with a directional predictor
  typedef enum logic [1:0] {
    SHAPE_ANY,
    SHAPE_16X8,
    SHAPE_8X16
  } shape_e;

  // ==========================================================================
  // Tokens from the syntax intake to the macroblock sequencer
  // ==========================================================================
  typedef struct packed {
    syn_kind_e          kind;
    mb_syntax_t         mb;
    logic [15:0]        nonzero;
    logic [MB_X_W-1:0]  mb_x;
    logic [MB_Y_W-1:0]  mb_y;
    slice_hdr_t         hdr;
    err_vec_t           err;
    logic [MB_ADDR_W:0] next_mb;
  } tok_t;

  // ==========================================================================
  // Macroblock jobs (decoded or concealed) with their slice context
  // ==========================================================================
  typedef struct packed {
    logic [MB_ADDR_W-1:0]    first_mb;
    logic [SLICE_NUM_W-1:0]  slice_num;
    logic                    bank;
    slice_type_e             slice_type;
    logic                    mbaff;
    logic                    direct_spatial;
    logic [4:0]              num_ref_idx_l0_minus1;
    logic [4:0]              num_ref_idx_l1_minus1;
    logic [5:0]              slice_qp;
    logic [1:0]              disable_deblocking_idc;
    logic signed [4:0]       filter_offset_a;
    logic signed [4:0]       filter_offset_b;
    logic signed [POC_W-1:0] poc_top;
    logic signed [POC_W-1:0] poc_bottom;
    logic [SLOT_W-1:0]       col_slot;
  } slice_ctx_t;

  typedef struct packed {
    mb_syntax_t        mb;
    logic [15:0]       nonzero;
    logic [MB_X_W-1:0] mb_x;
    logic [MB_Y_W-1:0] mb_y;
    logic              bottom;
    logic              last;
    logic              slice_first;
    logic              slice_empty;   // no macroblock decoded since the slice was taken
    logic              conceal_ref;   // a reference exists for concealment
    logic [SLOT_W-1:0] conceal_slot;
    slice_ctx_t        ctx;
  } job_t;

  // ==========================================================================
  // Derived macroblock results
  // ==========================================================================
  typedef struct packed {
    mb_info_t                        info;
    slice_ctx_t                      ctx;
    logic [15:0]                     nonzero;
    logic                            inter;
    logic                            grey;     // concealed without reference
    logic [1:0][3:0]                 pred;     // [list][quadrant]
    logic [1:0][3:0][REF_IDX_W-1:0]  ref_idx;
    logic [1:0][3:0][SLOT_W-1:0]     slot;
    logic [1:0][3:0]                 parity;
    logic [1:0][15:0][1:0][MV_W-1:0] mv;       // [list][block][y, x]
  } res_t;

  // ==========================================================================
  // Co-located motion record: 16 blocks of 8 bytes, block b at byte 8b
  // ==========================================================================
  typedef struct packed {
    logic [7:0]        reserved_7;
    logic [5:0]        reserved_6;
    logic              field;       // macroblock was a field macroblock
    logic              intra;
    logic              pred;        // block has motion
    logic              list1;       // motion taken from list 1
    logic              parity;      // referenced field is the bottom field
    logic [SLOT_W-1:0] slot;        // referenced picture
    logic [2:0]        reserved_4;
    logic [4:0]        ref_idx;     // refIdxCol as the picture used it
    mv_t               mv;
  } col_blk_t;

  typedef col_blk_t [15:0] col_rec_t;

  // ==========================================================================
  // Entropy neighbour context store
  // ==========================================================================
  typedef struct packed {
    logic       skip;
    logic       intra;
    logic       i_nxn;
    logic       ipcm;
    logic       b_skip_direct;
    logic       field;
    logic       transform_8x8;
    logic       chroma_mode_nz;
    logic [1:0] cbp_chroma;
    logic [2:0] cbf_dc;
    logic [3:0] cbp_luma;
  } nbx_mb_t;

  // One edge of a macroblock: the bottom row or the right column.
  typedef struct packed {
    logic [3:0][4:0]           tc_luma;
    logic [1:0][1:0][4:0]      tc_chroma;      // [Cb, Cr][edge block]
    logic [3:0]                cbf_luma;
    logic [1:0][1:0]           cbf_chroma_ac;
    logic [1:0][1:0][1:0]      ref_gt;         // [list][edge 8x8][above 1, above 0]
    logic [3:0][1:0][1:0][6:0] abs_mvd;        // [edge block][list][y, x]
  } nbx_edge_t;

  typedef struct packed {
    nbx_mb_t   mb;
    nbx_edge_t side;
  } nbx_t;

  // ==========================================================================
  // Motion and intra neighbour store
  // ==========================================================================
  typedef struct packed {
    logic            intra;
    logic            i_nxn;
    logic            field;
    logic [3:0][3:0] imode;  // edge blocks
    mot_t [1:0][3:0] mot;    // [list][edge block]
  } nbm_t;

  // Neighbours of the current macroblock as the derivations use them, with
  // MBAFF frame and field scaling applied.
  typedef struct packed {
    mot_t [1:0][3:0] a;       // left of rows 0..3
    mot_t [1:0][3:0] dl;      // left of rows 4r - 1, r = 1..3
    mot_t [1:0][3:0] b;
    mot_t [1:0]      c;
    mot_t [1:0]      d;
    logic [3:0][3:0] a_mode;
    logic [3:0]      a_dc;    // dcPredModePredictedFlag from the left side
    logic [3:0][3:0] b_mode;
    logic            b_dc;
    intra_avail_t    avail;
  } nbr_t;

  // ==========================================================================
  // MBAFF neighbour mapping (ITU-T H.264, table 6-4)
  // ==========================================================================
  // Neighbour row y_n (-1 up to the height minus one) of the current
  // macroblock, found by its row in the 32-row pair: which macroblock of the
  // neighbouring pair holds it (1 = bottom), the 4x4 block row there, and
  // whether it lies in the pair above. Without MBAFF a single macroblock
  // sits in the top half on the left and in the bottom half above.
  typedef struct packed {
    logic       above;
    logic       bot;
    logic [1:0] row;
  } nsel_t;

  function automatic nsel_t map_nb(input logic mbaff, input logic cur_field, input logic cur_bot,
                                   input logic nb_field, input logic signed [5:0] y_n,
                                   input logic chroma);
    nsel_t             sel;
    logic signed [7:0] pair_row;
    logic signed [7:0] max_h;
    // Only the 4x4 block row of the sample row is returned.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [7:0] row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic              field;
    logic              bot;
    logic              nb_fld;
    field  = mbaff && cur_field;
    bot    = mbaff && cur_bot;
    nb_fld = mbaff && nb_field;
    max_h  = chroma ? 8'sd8 : 8'sd16;
    if (field) pair_row = (8'(y_n) <<< 1) + 8'(bot);
    else pair_row = 8'(y_n) + (bot ? max_h : 8'sd0);
    sel.above = pair_row < 0;
    if (pair_row < 0) pair_row = pair_row + (max_h <<< 1);
    if (nb_fld) begin
      sel.bot = pair_row[0];
      row = pair_row >>> 1;
    end else begin
      sel.bot = pair_row >= max_h;
      row = sel.bot ? pair_row - max_h : pair_row;
    end
    sel.row = row[3:2];
    return sel;
  endfunction

  // ==========================================================================
  // Small arithmetic helpers
  // ==========================================================================
  function automatic logic signed [MV_W-1:0] median3(input logic signed [MV_W-1:0] a,
                                                     input logic signed [MV_W-1:0] b,
                                                     input logic signed [MV_W-1:0] c);
    logic ab;
    logic bc;
    logic ac;
    ab = a > b;
    bc = b > c;
    ac = a > c;
    if (ab == bc) return b;
    else if (ab != ac) return a;
    else return c;
  endfunction

  function automatic logic [5:0] chroma_qp(input logic [5:0] qp_y, input logic signed [4:0] offset);
    logic signed [7:0] qpi;
    qpi = $signed({2'b00, qp_y}) + 8'(offset);
    if (qpi < 0) qpi = 8'sd0;
    if (qpi > 51) qpi = 8'sd51;
    case (qpi[5:0])
      6'd30:   return 6'd29;
      6'd31:   return 6'd30;
      6'd32:   return 6'd31;
      6'd33:   return 6'd32;
      6'd34:   return 6'd32;
      6'd35:   return 6'd33;
      6'd36:   return 6'd34;
      6'd37:   return 6'd34;
      6'd38:   return 6'd35;
      6'd39:   return 6'd35;
      6'd40:   return 6'd36;
      6'd41:   return 6'd36;
      6'd42:   return 6'd37;
      6'd43:   return 6'd37;
      6'd44:   return 6'd37;
      6'd45:   return 6'd38;
      6'd46:   return 6'd38;
      6'd47:   return 6'd38;
      6'd48:   return 6'd39;
      6'd49:   return 6'd39;
      6'd50:   return 6'd39;
      6'd51:   return 6'd39;
      default: return qpi[5:0];
    endcase
  endfunction

  // 4x4 block index (z-order) of block column x, row y in 4x4 units
  function automatic logic [3:0] blk_idx(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

endpackage
