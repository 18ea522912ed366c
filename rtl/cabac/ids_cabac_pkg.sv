// ============================================================================
// ids_cabac_pkg.sv : bin requests, context layout and block tables
// ============================================================================

package ids_cabac_pkg;

  // ==========================================================================
  // Bin kinds, as the arithmetic engine takes them
  // ==========================================================================
  localparam logic [1:0] BIN_DECISION = 2'd0;
  localparam logic [1:0] BIN_BYPASS = 2'd1;
  localparam logic [1:0] BIN_TERMINATE = 2'd2;

  // ==========================================================================
  // Context indices and read addresses
  // ==========================================================================
  // ctxIdx of the standard, 0..459. A context state is {valMPS, pStateIdx}.
  localparam int unsigned CTX_W = 9;
  localparam int unsigned NUM_CTX = 460;
  localparam int unsigned STATE_W = 7;
  typedef logic [CTX_W-1:0] ctx_idx_t;
  typedef logic [STATE_W-1:0] ctx_state_t;

  // Context memory segments
  localparam int unsigned MB_CTX = 88;  // ctxIdx 0..84 and 399..401
  localparam int unsigned CBF_CTX = 20;  // ctxIdx 85..104
  localparam int unsigned SIG_CTX = 76;  // 61 for blocks of 4x4 and smaller, 15 for 8x8
  localparam int unsigned LAST_CTX = 70;  // 61 and 9
  localparam int unsigned ABS_CTX = 59;  // 49 and 10

  // Residual views hold the contexts of one block category
  localparam int unsigned VIEW_SIG = 15;
  localparam int unsigned VIEW_ABS = 10;

  typedef enum logic [2:0] {
    RD_NONE = 3'd0,
    RD_MB   = 3'd1,  // addr is the MB segment index
    RD_CBF  = 3'd2,  // addr is ctxIdx - 85
    RD_SIG  = 3'd3,  // addr is ctxIdxInc in the current view
    RD_LAST = 3'd4,
    RD_ABS  = 3'd5
  } rd_seg_e;

  typedef struct packed {
    rd_seg_e    seg;
    logic [6:0] addr;
  } ctx_rd_t;

  // One bin: kind, the context for write-back and forwarding, and where its
  // state is read
  typedef struct packed {
    logic       valid;
    logic [1:0] kind;
    ctx_idx_t   idx;
    ctx_rd_t    rd;
  } bin_t;

  // One engine request: bin 1, then the second bin for each value of bin 1
  // (valid low when that value ends the request). same flags a second bin
  // whose context is the one of bin 1.
  typedef struct packed {
    bin_t bin1;
    bin_t bin2_if0;
    bin_t bin2_if1;
    logic same_if0;
    logic same_if1;
  } req_t;

  function automatic bin_t no_bin();
    bin_t b;
    b = '0;
    return b;
  endfunction

  function automatic bin_t decision_bin(input ctx_idx_t idx, input rd_seg_e seg,
                                        input logic [6:0] addr);
    bin_t b;
    b.valid = 1'b1;
    b.kind = BIN_DECISION;
    b.idx = idx;
    b.rd.seg = seg;
    b.rd.addr = addr;
    return b;
  endfunction

  function automatic bin_t bypass_bin();
    bin_t b;
    b = '0;
    b.valid = 1'b1;
    b.kind = BIN_BYPASS;
    return b;
  endfunction

  function automatic bin_t terminate_bin();
    bin_t b;
    b = '0;
    b.valid = 1'b1;
    b.kind = BIN_TERMINATE;
    return b;
  endfunction

  // Decision bin on a macroblock-layer context
  function automatic bin_t mb_bin(input ctx_idx_t idx);
    logic [6:0] addr;
    addr = (idx >= 9'd399) ? 7'(idx - 9'd399 + 9'd85) : idx[6:0];
    return decision_bin(idx, RD_MB, addr);
  endfunction

  // ==========================================================================
  // Residual block slots
  // ==========================================================================
  // A slot names a block by its residual buffer chunk: luma 4x4 blocks 0..15
  // (8x8 blocks at 0, 4, 8, 12), luma DC 16, chroma DC 17 and 18, chroma AC
  // 19..26. Blocks are parsed in the order 16, 0..15, 17, 18, 19..26.
  localparam int unsigned BLK_SLOT_W = 5;
  localparam logic [BLK_SLOT_W-1:0] SLOT_LUMA_DC = 5'd16;
  localparam logic [BLK_SLOT_W-1:0] SLOT_CB_DC = 5'd17;
  localparam logic [BLK_SLOT_W-1:0] SLOT_CR_DC = 5'd18;
  localparam logic [BLK_SLOT_W-1:0] SLOT_AC0 = 5'd19;

  // ctxBlockCat: 0 luma DC, 1 luma AC, 2 luma 4x4, 3 chroma DC, 4 chroma AC,
  // 5 luma 8x8
  typedef logic [2:0] cat_t;

  function automatic cat_t slot_cat(input logic [BLK_SLOT_W-1:0] slot, input logic is_i16,
                                    input logic is_8x8);
    if (slot == SLOT_LUMA_DC) return 3'd0;
    if (slot < 5'd16) return is_8x8 ? 3'd5 : (is_i16 ? 3'd1 : 3'd2);
    if (slot < SLOT_AC0) return 3'd3;
    return 3'd4;
  endfunction

  function automatic logic [5:0] cat_last(input cat_t cat);
    unique case (cat)
      3'd1, 3'd4: return 6'd14;
      3'd3:       return 6'd3;
      3'd5:       return 6'd63;
      default:    return 6'd15;
    endcase
  endfunction

  // Parse order: luma DC, luma 0..15, chroma DC, chroma AC
  function automatic logic [26:0] coded_order(input logic is_i16, input logic is_8x8,
                                              input logic [5:0] pattern);
    logic [26:0] coded;
    coded[0] = is_i16;
    for (int b = 0; b < 16; b++) begin
      coded[1+b] = pattern[b/4] && (!is_8x8 || (b % 4 == 0));
    end
    coded[17] = pattern[5:4] != 2'd0;
    coded[18] = pattern[5:4] != 2'd0;
    for (int b = 19; b < 27; b++) coded[b] = pattern[5:4] == 2'd2;
    return coded;
  endfunction

  function automatic logic [4:0] slot_order(input logic [BLK_SLOT_W-1:0] slot);
    if (slot == SLOT_LUMA_DC) return 5'd0;
    if (slot < 5'd16) return slot + 5'd1;
    return slot;
  endfunction

  function automatic logic [BLK_SLOT_W-1:0] order_slot(input logic [4:0] order);
    if (order == 5'd0) return SLOT_LUMA_DC;
    if (order < 5'd17) return order - 5'd1;
    return order;
  endfunction

  // ctxIdx bases by category, clause 9.3.3.1.3
  localparam logic [5:0][8:0] CBF_BASE = {9'd0, 9'd101, 9'd97, 9'd93, 9'd89, 9'd85};
  localparam logic [5:0][8:0] SIG_FRAME_BASE = {9'd402, 9'd152, 9'd149, 9'd134, 9'd120, 9'd105};
  localparam logic [5:0][8:0] SIG_FIELD_BASE = {9'd436, 9'd324, 9'd321, 9'd306, 9'd292, 9'd277};
  localparam logic [5:0][8:0] LAST_FRAME_BASE = {9'd417, 9'd213, 9'd210, 9'd195, 9'd181, 9'd166};
  localparam logic [5:0][8:0] LAST_FIELD_BASE = {9'd451, 9'd385, 9'd382, 9'd367, 9'd353, 9'd338};
  localparam logic [5:0][8:0] ABS_BASE = {9'd426, 9'd266, 9'd257, 9'd247, 9'd237, 9'd227};

  // Segment offsets of each category's contexts
  localparam logic [5:0][6:0] SIG_SEG_BASE = {7'd61, 7'd47, 7'd44, 7'd29, 7'd15, 7'd0};
  localparam logic [5:0][6:0] ABS_SEG_BASE = {7'd49, 7'd39, 7'd30, 7'd20, 7'd10, 7'd0};

  // ==========================================================================
  // 8x8 significance map contexts, clause 9.3.3.1.3, Table 9-43
  // ==========================================================================
  localparam logic [3:0] SIG8X8_FRAME[63] = '{
      4'd0,
      4'd1,
      4'd2,
      4'd3,
      4'd4,
      4'd5,
      4'd5,
      4'd4,
      4'd4,
      4'd3,
      4'd3,
      4'd4,
      4'd4,
      4'd4,
      4'd5,
      4'd5,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd3,
      4'd3,
      4'd6,
      4'd7,
      4'd7,
      4'd7,
      4'd8,
      4'd9,
      4'd10,
      4'd9,
      4'd8,
      4'd7,
      4'd7,
      4'd6,
      4'd11,
      4'd12,
      4'd13,
      4'd11,
      4'd6,
      4'd7,
      4'd8,
      4'd9,
      4'd14,
      4'd10,
      4'd9,
      4'd8,
      4'd6,
      4'd11,
      4'd12,
      4'd13,
      4'd11,
      4'd6,
      4'd9,
      4'd14,
      4'd10,
      4'd9,
      4'd11,
      4'd12,
      4'd13,
      4'd11,
      4'd14,
      4'd10,
      4'd12
  };

  localparam logic [3:0] SIG8X8_FIELD[63] = '{
      4'd0,
      4'd1,
      4'd1,
      4'd2,
      4'd2,
      4'd3,
      4'd3,
      4'd4,
      4'd5,
      4'd6,
      4'd7,
      4'd7,
      4'd7,
      4'd8,
      4'd4,
      4'd5,
      4'd6,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd11,
      4'd12,
      4'd11,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd11,
      4'd12,
      4'd11,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd11,
      4'd12,
      4'd11,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd13,
      4'd13,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd13,
      4'd13,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd14,
      4'd14,
      4'd14,
      4'd14,
      4'd14
  };

  localparam logic [3:0] LAST8X8[63] = '{
      4'd0,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd5,
      4'd5,
      4'd5,
      4'd5,
      4'd6,
      4'd6,
      4'd6,
      4'd6,
      4'd7,
      4'd7,
      4'd7,
      4'd7,
      4'd8,
      4'd8,
      4'd8
  };

endpackage
