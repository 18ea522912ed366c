// ============================================================================
// ids_pkg.sv : shared constants, build parameters and record types
// ============================================================================

package ids_pkg;

  // ==========================================================================
  // Port widths
  // ==========================================================================
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // ==========================================================================
  // Picture and stream limits
  // ==========================================================================
  localparam int unsigned MB_X_W = 8;  // MB column 0..255
  localparam int unsigned MB_Y_W = 8;  // MB row 0..255
  localparam int unsigned MB_ADDR_W = 16;  // MB address 0..65535
  localparam int unsigned PITCH_W = 16;  // bytes
  localparam int unsigned NUM_SLOTS = 17;  // 16 references and the current picture
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned REF_IDX_W = 5;  // field lists of MBAFF field macroblocks hold 32
  localparam int unsigned POC_W = 32;
  localparam int unsigned MV_W = 16;  // quarter-sample units
  localparam int unsigned LEVEL_W = 16;  // coefficient levels, saturated
  localparam int unsigned RESID_W = 16;  // residual samples
  localparam int unsigned SLICE_NUM_W = 16;
  localparam int unsigned QUEUE_DEPTH = 4;  // descriptor ring entries
  localparam int unsigned QUEUE_PTR_W = 3;  // head and tail count modulo 8

  // ==========================================================================
  // AXI ID ranges
  // ==========================================================================
  localparam logic [AXI_ID_W-1:0] AXI_ID_CMD_BASE = 6'h00;  // 0x00..0x07
  localparam logic [AXI_ID_W-1:0] AXI_ID_WB_BASE = 6'h08;  // 0x08..0x0f
  localparam logic [AXI_ID_W-1:0] AXI_ID_COL_BASE = 6'h10;  // 0x10..0x17
  localparam logic [AXI_ID_W-1:0] AXI_ID_SPILL_BASE = 6'h18;  // 0x18..0x1f
  localparam logic [AXI_ID_W-1:0] AXI_ID_REF_BASE = 6'h20;  // 0x20..0x3f

  // ==========================================================================
  // Build parameters
  // ==========================================================================
  // Every build-dependent value is a function of the top-level SMALL bit.
  function automatic int unsigned max_width_mbs(input bit is_small);
    return is_small ? 128 : 256;
  endfunction

  // Both builds take 256 MB rows. The argument keeps the call form uniform.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned max_height_mbs(input bit is_small);
    return 256;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned cache_bytes(input bit is_small);
    return is_small ? 8192 : 32768;
  endfunction

  function automatic int unsigned cabac_bins(input bit is_small);
    return is_small ? 1 : 2;
  endfunction

  function automatic int unsigned max_reads(input bit is_small);
    return is_small ? 8 : 32;
  endfunction

  function automatic int unsigned itq_cycles_per_blk(input bit is_small);
    return is_small ? 4 : 1;
  endfunction

  function automatic int unsigned mci_pixels(input bit is_small);
    return is_small ? 4 : 16;
  endfunction

  function automatic int unsigned dbf_segments(input bit is_small);
    return is_small ? 2 : 4;
  endfunction

  // On-chip columns of each line store. The small build keeps a window and
  // spills the rest of the row.
  function automatic int unsigned line_store_mbs(input bit is_small);
    return is_small ? 16 : 256;
  endfunction

  // ==========================================================================
  // Row spill
  // ==========================================================================
  localparam int unsigned SPILL_STORES = 4;  // nbr, nbctx, ipr, dbf
  localparam int unsigned SPILL_MAX_BEATS = 16;  // longest burst
  localparam int unsigned SPILL_STORE_BYTES = 512;  // per MB column and store

  // Column slot of a record, a power of two of beats. A record longer than
  // one burst travels as two bursts.
  function automatic int unsigned spill_stride(input int unsigned rec_beats);
    return (rec_beats <= 1) ? 1 : (rec_beats <= 2) ? 2 : (rec_beats <= 4) ? 4 :
        (rec_beats <= 8) ? 8 : (rec_beats <= 16) ? 16 : 32;
  endfunction

  // Columns in one full spill burst
  function automatic int unsigned spill_burst_cols(input int unsigned rec_beats);
    return (spill_stride(rec_beats) > SPILL_MAX_BEATS) ? 1 :
        SPILL_MAX_BEATS / spill_stride(rec_beats);
  endfunction

  // ==========================================================================
  // Picture context (parameter block, descriptor, DPB table)
  // ==========================================================================
  typedef struct packed {
    logic [MB_X_W:0]    width_mbs;
    logic [MB_Y_W:0]    height_mbs;                         // frame height in MBs
    logic [PITCH_W-1:0] pitch;
    logic               frame_mbs_only;
    logic               mbaff;                              // mb_adaptive_frame_field_flag
    logic               direct_8x8_inference;
    logic [3:0]         log2_max_frame_num_minus4;
    logic [1:0]         poc_type;
    logic [3:0]         log2_max_poc_lsb_minus4;
    logic               delta_poc_always_zero;
    logic signed [31:0] offset_for_non_ref_pic;
    logic signed [31:0] offset_for_top_to_bottom_field;
    logic [7:0]         num_ref_frames_in_poc_cycle;
    logic signed [31:0] expected_delta_per_poc_cycle;
    logic [4:0]         max_num_ref_frames;
    logic               entropy_coding_mode;
    logic               bottom_field_pic_order_present;
    logic [4:0]         num_ref_idx_l0_default_minus1;
    logic [4:0]         num_ref_idx_l1_default_minus1;
    logic               weighted_pred;
    logic [1:0]         weighted_bipred_idc;
    logic signed [6:0]  pic_init_qp_minus26;
    logic signed [4:0]  chroma_qp_index_offset;
    logic signed [4:0]  second_chroma_qp_index_offset;
    logic               deblocking_filter_control_present;
    logic               constrained_intra_pred;
    logic               redundant_pic_cnt_present;
    logic               transform_8x8_mode;
    logic [ADDR_W-1:0]  poc_cycle_table;                    // cumulative offset_for_ref_frame
    logic [ADDR_W-1:0]  spill_base;                         // row spill region, small build
  } pic_params_t;

  // Weight-scale matrices in raster order, fall-back rules already applied.
  // 4x4 lists: Intra Y, Cb, Cr, Inter Y, Cb, Cr. 8x8 lists: Intra Y, Inter Y.
  typedef struct packed {
    logic [5:0][15:0][7:0] list4x4;
    logic [1:0][63:0][7:0] list8x8;
  } scaling_t;

  typedef struct packed {
    logic                    valid;        // slot holds a picture
    logic                    long_term;
    logic                    ref_top;      // top field used for reference
    logic                    ref_bottom;   // bottom field used for reference
    logic [15:0]             frame_num;    // FrameNum or LongTermFrameIdx
    logic signed [POC_W-1:0] poc_top;
    logic signed [POC_W-1:0] poc_bottom;
    logic [ADDR_W-1:0]       luma_base;
    logic [ADDR_W-1:0]       chroma_base;
    logic [ADDR_W-1:0]       motion_base;
  } dpb_slot_t;

  typedef struct packed {
    logic [ADDR_W-1:0]  stream_addr;
    logic [31:0]        stream_len;             // bytes
    logic [ADDR_W-1:0]  param_addr;
    logic [ADDR_W-1:0]  dpb_addr;
    logic [ADDR_W-1:0]  status_addr;
    logic [SLOT_W-1:0]  cur_slot;
    logic signed [31:0] prev_poc_msb;           // prevPicOrderCntMsb
    logic [31:0]        prev_poc_lsb;           // prevPicOrderCntLsb
    logic [31:0]        prev_frame_num_offset;
    logic [15:0]        prev_frame_num;
    logic [31:0]        tag;
  } desc_t;

  // ==========================================================================
  // Error classes (status record, counters, unit flags)
  // ==========================================================================
  typedef enum int unsigned {
    ERR_TRUNC       = 0,  // slice data ended early, reads past the buffer
    ERR_SYNTAX      = 1,  // illegal code or value out of range
    ERR_MB_COUNT    = 2,  // macroblock count past the picture
    ERR_CABAC_TERM  = 3,  // end_of_slice disagrees with the end of the NAL unit
    ERR_RANGE       = 4,  // value saturated at the standard's range
    ERR_AXI         = 5,  // AXI error response
    ERR_REJECT      = 6,  // picture rejected by set-up checks
    ERR_REF_MISSING = 7,  // active list entry without a picture
    ERR_SLICE_DROP  = 8,  // slice dropped (first_mb_in_slice not ahead)
    ERR_UNSUPPORTED = 9   // field picture, slice groups or other unsupported syntax
  } err_class_e;

  localparam int unsigned NUM_ERR = 10;
  typedef logic [NUM_ERR-1:0] err_vec_t;

  // ==========================================================================
  // Slice header and reference lists
  // ==========================================================================
  typedef enum logic [1:0] {
    SLICE_P = 2'd0,
    SLICE_B = 2'd1,
    SLICE_I = 2'd2
  } slice_type_e;

  typedef enum logic [1:0] {
    WEIGHT_NONE     = 2'd0,
    WEIGHT_EXPLICIT = 2'd1,
    WEIGHT_IMPLICIT = 2'd2
  } weight_mode_e;

  typedef struct packed {
    logic [SLICE_NUM_W-1:0]  slice_num;               // order within the picture
    logic                    bank;                    // slice table bank
    slice_type_e             slice_type;
    logic [MB_ADDR_W-1:0]    first_mb;                // first_mb_in_slice * (1 + MbaffFrameFlag)
    logic [15:0]             frame_num;
    logic                    idr;
    logic [1:0]              nal_ref_idc;
    logic                    mbaff_frame;             // MbaffFrameFlag
    logic                    direct_spatial;
    logic [4:0]              num_ref_idx_l0_minus1;
    logic [4:0]              num_ref_idx_l1_minus1;
    logic [1:0]              cabac_init_idc;
    logic [5:0]              slice_qp;                // SliceQPY
    logic [1:0]              disable_deblocking_idc;
    logic signed [4:0]       filter_offset_a;         // slice_alpha_c0_offset_div2 << 1
    logic signed [4:0]       filter_offset_b;         // slice_beta_offset_div2 << 1
    weight_mode_e            weight_mode;
    logic [2:0]              luma_log2_wd;
    logic [2:0]              chroma_log2_wd;
    logic signed [POC_W-1:0] poc_top;                 // current picture
    logic signed [POC_W-1:0] poc_bottom;
    logic [SLOT_W-1:0]       col_slot;                // RefPicList1[0] of a B slice
    logic                    col_valid;
    logic                    no_reference;            // P or B slice without any reference
  } slice_hdr_t;

  // One frame list entry. Field macroblocks of MBAFF address entry
  // refIdx >> 1 with parity from refIdx[0], as in the standard.
  typedef struct packed {
    logic                    valid;        // holds a picture, else concealment fill
    logic [SLOT_W-1:0]       slot;
    logic                    long_term;
    logic signed [POC_W-1:0] poc_top;
    logic signed [POC_W-1:0] poc_bottom;
    logic signed [8:0]       luma_weight;
    logic signed [7:0]       luma_offset;
    logic signed [8:0]       cb_weight;
    logic signed [7:0]       cb_offset;
    logic signed [8:0]       cr_weight;
    logic signed [7:0]       cr_offset;
  } ref_entry_t;

  // ==========================================================================
  // Macroblock syntax (entropy decoders to ids_mbp)
  // ==========================================================================
  typedef enum logic [2:0] {
    MBC_I_NXN   = 3'd0,  // I_NxN, 4x4 or 8x8 by transform_8x8
    MBC_I_16X16 = 3'd1,
    MBC_I_PCM   = 3'd2,
    MBC_P_SKIP  = 3'd3,
    MBC_B_SKIP  = 3'd4,
    MBC_INTER   = 3'd5,  // every other P and B type, B_Direct_16x16 included
    MBC_CONCEAL = 3'd6   // concealment, emitted by ids_mbp only
  } mb_class_e;

  typedef enum logic [1:0] {
    PART_16X16 = 2'd0,
    PART_16X8  = 2'd1,
    PART_8X16  = 2'd2,
    PART_8X8   = 2'd3
  } part_e;

  typedef enum logic [1:0] {
    PRED_L0     = 2'd0,
    PRED_L1     = 2'd1,
    PRED_BI     = 2'd2,
    PRED_DIRECT = 2'd3
  } pred_dir_e;

  typedef enum logic [1:0] {
    SUB_8X8 = 2'd0,
    SUB_8X4 = 2'd1,
    SUB_4X8 = 2'd2,
    SUB_4X4 = 2'd3
  } sub_part_e;

  // Per-block arrays use the standard's 4x4 luma block index (z-order, so
  // block b lies in 8x8 quadrant b / 4). mvd values are replicated over every
  // 4x4 block that their (sub-)partition covers.
  typedef struct packed {
    logic [MB_ADDR_W-1:0] mb_addr;
    logic field;  // mb_field_decoding_flag, inferred when absent
    mb_class_e mb_class;
    logic [5:0] mb_type;  // mb_type as coded, for traces
    part_e part;
    logic [3:0][1:0] part_pred;  // pred_dir_e per 8x8 quadrant
    logic [3:0][1:0] sub_part;  // sub_part_e per 8x8 quadrant
    logic transform_8x8;
    logic [1:0] i16_mode;  // Intra16x16PredMode
    logic [1:0] chroma_mode;  // intra_chroma_pred_mode
    logic [15:0] prev_intra_flag;  // 8x8: entries 0, 4, 8, 12
    logic [15:0][2:0] rem_intra_mode;
    logic [1:0][3:0][REF_IDX_W-1:0] ref_idx;  // [list][quadrant]
    logic [1:0][15:0][1:0][MV_W-1:0] mvd;  // [list][block][y, x]
    logic [5:0] cbp;  // [3:0] luma 8x8, [5:4] chroma
    logic signed [6:0] qp_delta;  // mb_qp_delta
    logic resid;  // residual slot committed
    logic [15:0][4:0] total_coeff_luma;  // per 4x4 block, CAVLC nC
    logic [1:0][3:0][4:0] total_coeff_chroma;  // [Cb, Cr][AC block]
    logic [15:0] cbf_luma;  // coded_block_flag per 4x4 (8x8 replicated)
    logic [1:0][3:0] cbf_chroma_ac;  // [Cb, Cr][block]
    logic [2:0] cbf_dc;  // Cr DC, Cb DC, luma DC
  } mb_syntax_t;

  typedef enum logic [1:0] {
    SYN_MB          = 2'd0,  // one decoded macroblock
    SYN_SLICE_START = 2'd1,  // slice header token, ahead of its macroblocks
    SYN_SLICE_END   = 2'd2,  // slice closed, with error flags
    SYN_PIC_END     = 2'd3   // no further slices for this picture
  } syn_kind_e;

  // ==========================================================================
  // Entropy neighbour context (ids_mbp to the entropy decoders)
  // ==========================================================================
  // MB-level neighbour (mbAddrA covers luma (-1, 0), mbAddrB covers (0, -1)).
  typedef struct packed {
    logic       avail;
    logic       skip;            // P_Skip or B_Skip
    logic       intra;
    logic       i_nxn;
    logic       ipcm;
    logic       b_skip_direct;   // B_Skip or B_Direct_16x16
    logic       pair_field;      // neighbouring pair is a field pair
    logic       transform_8x8;
    logic       chroma_mode_nz;  // intra_chroma_pred_mode != 0
    logic [1:0] cbp_chroma;
    logic [2:0] cbf_dc;          // Cr DC, Cb DC, luma DC
  } nb_mb_t;

  // Edge blocks on the side of the current macroblock. Values are already
  // resolved to the standard's condTermFlag and nA/nB meaning, including the
  // MBAFF frame/field rules, so the entropy decoders use them directly.
  typedef struct packed {
    logic [3:0]                avail;               // per luma edge block
    logic [3:0][4:0]           total_coeff_luma;
    logic [1:0][1:0]           chroma_avail;        // [Cb, Cr][edge block]
    logic [1:0][1:0][4:0]      total_coeff_chroma;
    logic [3:0]                cbf_luma;
    logic [1:0][1:0]           cbf_chroma_ac;
    logic [1:0]                cbp_luma;            // cbp bit of the edge 8x8 blocks
    logic [1:0][1:0]           ref_cond;            // [list][edge 8x8] ref_idx condTermFlag
    logic [3:0][1:0][1:0][6:0] abs_mvd;             // [edge block][list][y, x], saturated
  } nb_edge_t;

  typedef struct packed {
    logic     pair_a_avail;  // left pair
    logic     pair_a_field;
    logic     pair_b_avail;  // pair above
    logic     pair_b_field;
    nb_mb_t   mb_a;
    nb_mb_t   mb_b;
    nb_edge_t edge_a;        // left column, rows 0..3
    nb_edge_t edge_b;        // top row, columns 0..3
  } nb_ctx_t;

  // ==========================================================================
  // Residual buffer layout (entropy decoders to ids_itq)
  // ==========================================================================
  // A chunk is 16 levels in scan order (index 0 first). AC blocks keep
  // scan position 0 at zero. An 8x8 block uses chunks 4q..4q+3 of its quadrant
  // q, chunk 4q+k holding 8x8 scan positions 4i+k (the CAVLC interleave).
  // I_PCM: chunks 0..15 hold luma rows, 19..22 Cb rows and 23..26 Cr rows,
  // two chroma rows per chunk.
  // Layout constants, each used by the units that address that chunk
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CHUNK_LUMA0 = 0;
  localparam int unsigned CHUNK_LUMA_DC = 16;
  localparam int unsigned CHUNK_CB_DC = 17;
  localparam int unsigned CHUNK_CR_DC = 18;
  localparam int unsigned CHUNK_CB_AC0 = 19;
  localparam int unsigned CHUNK_CR_AC0 = 23;
  localparam int unsigned NUM_CHUNKS = 27;
  localparam int unsigned CHUNK_W = 5;

  typedef logic [15:0][LEVEL_W-1:0] chunk_t;
  typedef logic [NUM_CHUNKS-1:0] chunk_mask_t;

  // ==========================================================================
  // Back-end records (ids_mbp to ids_itq, ids_ipr, ids_dbf)
  // ==========================================================================
  // Intra neighbour availability after slice, picture edge and constrained
  // intra rules. a_top and a_bot differ only for MBAFF left pairs.
  typedef struct packed {
    logic a_top;
    logic a_bot;
    logic b;
    logic c;
    logic d;
    logic a_field;  // left pair is a field pair
    logic b_field;  // pair above is a field pair
  } intra_avail_t;

  typedef struct packed {
    logic [MB_ADDR_W-1:0] mb_addr;
    logic [MB_X_W-1:0]    mb_x;
    logic [MB_Y_W-1:0]    mb_y;           // MB row in the frame
    logic                 field;
    logic                 bottom;         // bottom macroblock of an MBAFF pair
    mb_class_e            mb_class;
    logic                 intra;
    logic                 transform_8x8;
    logic [15:0][3:0]     intra_mode;     // per 4x4 block; 8x8 modes at 0, 4, 8, 12
    logic [1:0]           i16_mode;
    logic [1:0]           chroma_mode;
    logic [5:0]           qp_y;           // QPY (0 for I_PCM)
    logic [5:0]           qp_cb;          // QPC of Cb
    logic [5:0]           qp_cr;          // QPC of Cr
    logic [5:0]           cbp;
    logic                 resid;          // pop a residual slot
    logic                 last;           // last macroblock of the picture
    intra_avail_t         avail;
  } mb_info_t;

  // Reference identity for deblocking comparisons. For field macroblocks the
  // parity tells the two fields of one frame apart.
  typedef struct packed {
    logic              used;    // predFlagLX
    logic [SLOT_W-1:0] slot;
    logic              parity;  // bottom field
  } ref_id_t;

  typedef struct packed {
    logic [MB_ADDR_W-1:0]            mb_addr;
    logic [MB_X_W-1:0]               mb_x;
    logic [MB_Y_W-1:0]               mb_y;
    logic                            field;
    logic                            bottom;
    logic                            intra;
    logic                            transform_8x8;
    logic [5:0]                      qp_y;
    logic [SLICE_NUM_W-1:0]          slice_num;
    logic [1:0]                      disable_deblocking_idc;
    logic signed [4:0]               filter_offset_a;
    logic signed [4:0]               filter_offset_b;
    logic [15:0]                     nonzero;                 // luma 4x4 blocks with coefficients
    ref_id_t [1:0][3:0]              ref_id;                  // [list][quadrant]
    logic [1:0][15:0][1:0][MV_W-1:0] mv;                      // [list][block][y, x]
    logic                            last;
  } dbf_info_t;

  // ==========================================================================
  // Partition motion (ids_mbp to ids_ref and ids_mci)
  // ==========================================================================
  typedef struct packed {
    logic [MB_ADDR_W-1:0]      mb_addr;
    logic [MB_X_W-1:0]         mb_x;
    logic [MB_Y_W-1:0]         mb_y;
    logic                      field;       // current MB is a field MB
    logic                      bottom;
    logic [1:0]                x4;          // position in 4x4 units
    logic [1:0]                y4;
    logic [2:0]                w4;          // size in 4x4 units, 1..4
    logic [2:0]                h4;
    logic [1:0]                pred;        // [list] predFlagLX
    logic [1:0][REF_IDX_W-1:0] ref_idx;     // for weights
    logic [1:0][SLOT_W-1:0]    slot;
    logic [1:0]                ref_parity;  // field MBs: bottom-field reference
    logic [1:0][1:0][MV_W-1:0] mv;          // [list][y, x]
    logic                      bank;        // slice table bank
    logic                      conceal;     // mid-grey when no reference exists
    logic                      mb_last;     // last partition of the macroblock
    logic                      pic_last;    // last partition of the picture
  } mv_part_t;

  // ==========================================================================
  // Pixel records
  // ==========================================================================
  // Luma 4x4 blocks 0..15 in the standard's order, then Cb 16..19, Cr 20..23.
  localparam int unsigned BLK_W = 5;
  typedef logic [15:0][7:0] blk_pix_t;
  typedef logic [15:0][RESID_W-1:0] blk_res_t;

  // Window rows from the reference cache. Narrow windows come two rows a beat.
  localparam int unsigned REF_ROW_BYTES = 21;
  typedef logic [REF_ROW_BYTES-1:0][7:0] ref_row_t;

  // Write-back segments: 16 bytes of one picture row, luma or NV12 chroma.
  typedef enum logic {
    PLANE_LUMA   = 1'b0,
    PLANE_CHROMA = 1'b1
  } plane_e;

  // ==========================================================================
  // Co-located motion record (memory), see the interface specification
  // ==========================================================================
  localparam int unsigned COL_RECORD_BYTES = 128;
  localparam int unsigned COL_RECORD_BEATS = COL_RECORD_BYTES / 16;

  // ==========================================================================
  // Temporal scaling, ITU-T H.264 clauses 8.4.1.2.3 and 8.4.2.3.1
  // ==========================================================================
  localparam int unsigned TX_W = 16;
  localparam int unsigned DSF_W = 11;

  typedef logic signed [TX_W-1:0] tx_t;
  typedef tx_t [255:0] tx_table_t;

  // tx = (16384 + Abs(td / 2)) / td for every clipped td, indexed by the
  // 8-bit two's complement of td. A constant table, so no divider is built.
  function automatic tx_table_t tx_table();
    tx_table_t table_value;
    int        td;
    for (int i = 0; i < 256; i++) begin
      td = (i < 128) ? i : i - 256;
      if (td == 0) table_value[i] = '0;
      else table_value[i] = TX_W'((16384 + ((td < 0) ? -td : td) / 2) / td);
    end
    return table_value;
  endfunction

  // tb and td are clipped to -128..127
  function automatic logic signed [7:0] clip_dist(input logic signed [POC_W:0] value);
    if (value < -128) return -8'sd128;
    else if (value > 127) return 8'sd127;
    else return value[7:0];
  endfunction

  // DistScaleFactor = Clip3(-1024, 1023, (tb * tx + 32) >> 6)
  function automatic logic signed [DSF_W-1:0] dist_scale(input logic signed [7:0] tb,
                                                         input tx_t tx);
    logic signed [TX_W+8:0] scaled;
    scaled = ((TX_W + 9)'(tb) * (TX_W + 9)'(tx) + (TX_W + 9)'(32)) >>> 6;
    if (scaled < -1024) return DSF_W'(-1024);
    else if (scaled > 1023) return DSF_W'(1023);
    else return scaled[DSF_W-1:0];
  endfunction

endpackage
