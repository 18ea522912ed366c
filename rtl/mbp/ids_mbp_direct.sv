// ============================================================================
// ids_mbp_direct.sv : temporal direct scaling and spatial colZeroFlag
// ============================================================================

module ids_mbp_direct
  import ids_pkg::*;
  import ids_mbp_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  dpb_slot_t   [NUM_SLOTS-1:0]             dpb,
    input  logic                                    setup,
    input  logic                                    setup_table,
    input  logic                                    setup_mbaff,
    input  logic signed [    POC_W-1:0]             cur_poc_top,
    input  logic signed [    POC_W-1:0]             cur_poc_bottom,
    input  logic        [         15:0][SLOT_W-1:0] list0_slot,
    input  logic        [          4:0]             num_l0_minus1,
    input  logic        [   SLOT_W-1:0]             list1_slot,
    output logic                                    setup_done,
    input  logic                                    mbaff,
    input  logic                                    cur_field,
    input  logic                                    cur_bottom,
    input  logic                                    inference,
    input  col_rec_t    [          1:0]             col_pair,
    input  logic                                    blk_valid,
    input  logic        [          3:0]             blk_index,
    output logic                                    out_valid,
    output logic        [          3:0]             out_index,
    output logic        [REF_IDX_W-1:0]             out_ref0,
    output mv_t                                     out_mv0,
    output mv_t                                     out_mv1,
    output logic        [         15:0]             col_zero
);

  localparam int unsigned DSF_DEPTH = 128;
  localparam int unsigned DSF_AW = $clog2(DSF_DEPTH);
  localparam int unsigned FRAME_ENTRIES = 16;
  localparam int unsigned ALL_ENTRIES = FRAME_ENTRIES + 64;

  typedef enum logic [1:0] {
    VS_ONE_TO_ONE,
    VS_FRM_TO_FLD,
    VS_FLD_TO_FRM
  } vscale_e;

  // Temporal scaling table
  localparam tx_table_t TX = tx_table();

  function automatic logic signed [POC_W-1:0] min_poc(input logic signed [POC_W-1:0] a,
                                                      input logic signed [POC_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ==========================================================================
  // Co-located block of a 4x4 block (ITU-T H.264, table 8-8)
  // ==========================================================================
  // In MBAFF frames col_pair holds the co-located pair, else entry 0 holds the
  // co-located macroblock. (x, y) is the 4x4 block whose upper-left sample is
  // (xCol, yCol). A frame macroblock over a field pair reads rows 2 x bottom
  // and 2 x bottom + 1 of the field macroblock nearer in POC, a field
  // macroblock over a frame pair reads rows 0 and 2 of both macroblocks.
  typedef struct packed {
    col_blk_t blk;
    vscale_e  scale;
  } col_sel_t;

  logic col_bottom_near;

  function automatic col_sel_t col_select(input col_rec_t [1:0] pair, input logic [3:0] yx);
    col_sel_t       sel;
    logic     [1:0] x;
    logic     [1:0] y;
    logic           own;
    logic           col_field;
    logic           rec_sel;
    logic     [1:0] row;
    x         = yx[1:0];
    y         = yx[3:2];
    own       = mbaff && cur_bottom;
    col_field = mbaff && pair[own][0].field;
    if (mbaff && !cur_field && col_field) begin
      rec_sel   = col_bottom_near;
      row       = {cur_bottom, y[1]};
      sel.scale = VS_FLD_TO_FRM;
    end else if (mbaff && cur_field && !col_field) begin
      rec_sel   = y[1];
      row       = {y[0], 1'b0};
      sel.scale = VS_FRM_TO_FLD;
    end else begin
      rec_sel   = own;
      row       = y;
      sel.scale = VS_ONE_TO_ONE;
    end
    sel.blk = pair[rec_sel][blk_idx(x, row)];
    return sel;
  endfunction

  // Block (x, y) read for block b, the quadrant corner under
  // direct_8x8_inference
  function automatic logic [3:0] col_yx(input logic [3:0] b);
    return inference ? {b[3], b[3], b[2], b[2]} : {b[3], b[1], b[2], b[0]};
  endfunction

  // ==========================================================================
  // Slice set-up: DistScaleFactor table and the nearer co-located field
  // ==========================================================================
  // Entries 0 to 15 serve frame macroblocks by refIdxL0. In MBAFF slices 64
  // more serve field macroblocks, by parity and field refIdxL0, with field
  // POCs (ITU-T H.264, clause 8.4.1.2.3). One entry is computed a cycle.
  logic                     setup_busy;
  logic        [       6:0] setup_count;
  logic                     setup_last;
  logic        [       6:0] setup_end;
  logic        [DSF_AW-1:0] setup_addr;
  logic                     setup_field;
  logic                     setup_par;
  logic        [       5:0] setup_fcount;
  logic        [       4:0] setup_ref;
  logic                     table_mbaff;
  logic        [       3:0] setup_entry;
  logic signed [ POC_W-1:0] pic0_top;
  logic signed [ POC_W-1:0] pic0_bottom;
  logic                     pic0_long;
  logic signed [ POC_W-1:0] pic1_top;
  logic signed [ POC_W-1:0] pic1_bottom;
  logic signed [ POC_W-1:0] cur_frame_poc;

  logic                     pa_valid;
  logic        [DSF_AW-1:0] pa_addr;
  logic signed [ POC_W-1:0] pa_cur;
  logic signed [ POC_W-1:0] pa_poc0;
  logic signed [ POC_W-1:0] pa_poc1;
  logic                     pa_long;
  logic                     pb_valid;
  logic        [DSF_AW-1:0] pb_addr;
  logic signed [       7:0] pb_tb;
  logic signed [       7:0] pb_td;
  logic                     pb_long;
  logic                     tx_valid;
  logic        [DSF_AW-1:0] tx_addr;
  logic signed [       7:0] tx_tb;
  tx_t                      tx_q;
  logic                     tx_copy;
  logic                     table_done;
  logic        [       1:0] near_step;
  logic signed [   POC_W:0] near_top;
  logic signed [   POC_W:0] near_bottom;

  assign setup_field   = setup_count >= 7'(FRAME_ENTRIES);
  assign setup_fcount  = 6'(setup_count - 7'(FRAME_ENTRIES));
  assign setup_par     = setup_fcount[5];
  assign setup_ref     = setup_field ? setup_fcount[4:0] : setup_count[4:0];
  assign setup_entry   = setup_field ? setup_ref[4:1] : setup_ref[3:0];
  assign setup_addr    = setup_field ? {1'b1, setup_par, setup_ref} : {2'b00, setup_ref};
  assign pic0_top      = dpb[list0_slot[setup_entry]].poc_top;
  assign pic0_bottom   = dpb[list0_slot[setup_entry]].poc_bottom;
  assign pic0_long     = dpb[list0_slot[setup_entry]].long_term;
  assign pic1_top      = dpb[list1_slot].poc_top;
  assign pic1_bottom   = dpb[list1_slot].poc_bottom;
  assign setup_end     = table_mbaff ? 7'(ALL_ENTRIES - 1) : 7'(FRAME_ENTRIES - 1);
  assign setup_last    = setup_count == setup_end;
  assign cur_frame_poc = min_poc(cur_poc_top, cur_poc_bottom);

  // Entry addresses: frame {00, refIdx}, field {1, parity, refIdx}. Counts
  // 16 to 47 are top field macroblocks and 48 to 79 bottom ones.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_busy  <= 1'b0;
      setup_count <= '0;
      table_mbaff <= 1'b0;
      table_done  <= 1'b0;
      near_step   <= '0;
      pa_valid    <= 1'b0;
      pb_valid    <= 1'b0;
      tx_valid    <= 1'b0;
      setup_done  <= 1'b0;
    end else begin
      pa_valid <= setup_busy;
      pb_valid <= pa_valid;
      tx_valid <= pb_valid;
      if (setup) begin
        setup_busy  <= setup_table;
        setup_count <= '0;
        table_mbaff <= setup_mbaff;
        table_done  <= !setup_table;
        near_step   <= 2'd1;
        setup_done  <= 1'b0;
      end else begin
        if (setup_busy) begin
          setup_count <= setup_count + 1'b1;
          if (setup_last) setup_busy <= 1'b0;
        end
        if (tx_valid && !setup_busy && !pa_valid && !pb_valid) table_done <= 1'b1;
        if (near_step != 2'd0) near_step <= near_step + 1'b1;
        if (table_done && (near_step == 2'd0)) setup_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pa_addr         <= '0;
      pa_cur          <= '0;
      pa_poc0         <= '0;
      pa_poc1         <= '0;
      pa_long         <= 1'b0;
      pb_addr         <= '0;
      pb_tb           <= '0;
      pb_td           <= '0;
      pb_long         <= 1'b0;
      tx_addr         <= '0;
      tx_tb           <= '0;
      tx_q            <= '0;
      tx_copy         <= 1'b0;
      near_top        <= '0;
      near_bottom     <= '0;
      col_bottom_near <= 1'b0;
    end else begin
      pa_addr <= setup_addr;
      pa_long <= pic0_long;
      if (!setup_field) begin
        pa_cur  <= cur_frame_poc;
        pa_poc0 <= min_poc(pic0_top, pic0_bottom);
        pa_poc1 <= min_poc(pic1_top, pic1_bottom);
      end else begin
        pa_cur  <= setup_par ? cur_poc_bottom : cur_poc_top;
        pa_poc0 <= (setup_par ^ setup_ref[0]) ? pic0_bottom : pic0_top;
        pa_poc1 <= setup_par ? pic1_bottom : pic1_top;
      end

      pb_addr <= pa_addr;
      pb_tb   <= clip_dist((POC_W + 1)'(pa_cur) - (POC_W + 1)'(pa_poc0));
      pb_td   <= clip_dist((POC_W + 1)'(pa_poc1) - (POC_W + 1)'(pa_poc0));
      pb_long <= pa_long;

      tx_addr <= pb_addr;
      tx_tb   <= pb_tb;
      tx_q    <= TX[$unsigned(pb_td)];
      tx_copy <= pb_long || (pb_td == 0);

      // topAbsDiffPOC against bottomAbsDiffPOC (table 8-6)
      near_top    <= (POC_W + 1)'(pic1_top) - (POC_W + 1)'(cur_frame_poc);
      near_bottom <= (POC_W + 1)'(pic1_bottom) - (POC_W + 1)'(cur_frame_poc);
      if (near_step == 2'd2) begin
        col_bottom_near <= ((near_top < 0) ? -near_top : near_top) >=
            ((near_bottom < 0) ? -near_bottom : near_bottom);
      end
    end
  end

  // ==========================================================================
  // Temporal direct, one block a cycle
  // ==========================================================================
  // S0 selects the co-located block, S1 maps its reference to the lowest
  // list 0 index that holds the same picture and reads the table, S2
  // multiplies, the output stage rounds.
  logic                         s0_valid;
  logic        [           3:0] s0_index;
  col_sel_t                     s0_sel;
  logic                         s1_valid;
  logic        [           3:0] s1_index;
  logic        [ REF_IDX_W-1:0] s1_ref0;
  mv_t                          s1_mv_col;
  logic                         s2_valid;
  logic        [           3:0] s2_index;
  logic        [ REF_IDX_W-1:0] s2_ref0;
  mv_t                          s2_mv_col;
  logic                         s2_copy;
  logic signed [DSF_W+MV_W-1:0] s2_prod_x;
  logic signed [DSF_W+MV_W-1:0] s2_prod_y;
  logic        [           3:0] map_index;
  logic                         map_found;
  logic        [ REF_IDX_W-1:0] ref0;
  mv_t                          mv_col;
  logic        [    DSF_AW-1:0] dsf_rd_addr;
  logic        [       DSF_W:0] dsf_rd_data;

  always_comb begin
    map_index = '0;
    map_found = 1'b0;
    for (int i = 15; i >= 0; i--) begin
      if ((5'(i) <= num_l0_minus1) && (list0_slot[i] == s0_sel.blk.slot)) begin
        map_index = 4'(i);
        map_found = 1'b1;
      end
    end
  end

  // A field macroblock takes the field the co-located block referred to, or
  // over a frame the field of its own parity.
  always_comb begin
    logic signed [MV_W-1:0] mv_y;
    mv_y   = $signed(s0_sel.blk.mv[1]);
    ref0   = '0;
    mv_col = '0;
    if (!s0_sel.blk.intra && s0_sel.blk.pred) begin
      if (!map_found) ref0 = '0;
      else if (mbaff && cur_field) begin
        ref0 = {map_index, (s0_sel.scale == VS_ONE_TO_ONE) && (s0_sel.blk.parity ^ cur_bottom)};
      end else ref0 = REF_IDX_W'(map_index);
      mv_col[0] = s0_sel.blk.mv[0];
      case (s0_sel.scale)
        VS_FRM_TO_FLD: mv_col[1] = MV_W'((mv_y + $signed(MV_W'(mv_y < 0))) >>> 1);
        VS_FLD_TO_FRM: mv_col[1] = MV_W'(mv_y <<< 1);
        default:       mv_col[1] = MV_W'(mv_y);
      endcase
    end
  end

  assign dsf_rd_addr = (mbaff && cur_field) ? {1'b1, cur_bottom, ref0} : {2'b00, ref0};

  ids_ram_1r1w #(
      .WIDTH(DSF_W + 1),
      .DEPTH(DSF_DEPTH)
  ) u_dsf (
      .clk    (clk),
      .wr_en  (tx_valid),
      .wr_addr(tx_addr),
      .wr_data({tx_copy, dist_scale(tx_tb, tx_q)}),
      .rd_en  (s0_valid),
      .rd_addr(dsf_rd_addr),
      .rd_data(dsf_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid  <= 1'b0;
      s0_index  <= '0;
      s0_sel    <= '0;
      s1_valid  <= 1'b0;
      s1_index  <= '0;
      s1_ref0   <= '0;
      s1_mv_col <= '0;
      s2_valid  <= 1'b0;
      s2_index  <= '0;
      s2_ref0   <= '0;
      s2_mv_col <= '0;
      s2_copy   <= 1'b0;
      s2_prod_x <= '0;
      s2_prod_y <= '0;
      out_valid <= 1'b0;
      out_index <= '0;
      out_ref0  <= '0;
      out_mv0   <= '0;
      out_mv1   <= '0;
    end else begin
      s0_valid  <= blk_valid;
      s0_index  <= blk_index;
      s0_sel    <= col_select(col_pair, col_yx(blk_index));

      s1_valid  <= s0_valid;
      s1_index  <= s0_index;
      s1_ref0   <= ref0;
      s1_mv_col <= mv_col;

      s2_valid  <= s1_valid;
      s2_index  <= s1_index;
      s2_ref0   <= s1_ref0;
      s2_mv_col <= s1_mv_col;
      s2_copy   <= dsf_rd_data[DSF_W];
      s2_prod_x <= $signed(dsf_rd_data[DSF_W-1:0]) * $signed(s1_mv_col[0]);
      s2_prod_y <= $signed(dsf_rd_data[DSF_W-1:0]) * $signed(s1_mv_col[1]);

      out_valid <= s2_valid;
      out_index <= s2_index;
      out_ref0  <= s2_ref0;
      if (s2_copy) begin
        out_mv0 <= s2_mv_col;
        out_mv1 <= '0;
      end else begin
        out_mv0[0] <= MV_W'((s2_prod_x + (DSF_W + MV_W)'(128)) >>> 8);
        out_mv0[1] <= MV_W'((s2_prod_y + (DSF_W + MV_W)'(128)) >>> 8);
        out_mv1[0] <= MV_W'(((s2_prod_x + (DSF_W + MV_W)'(128)) >>> 8) - $signed(s2_mv_col[0]));
        out_mv1[1] <= MV_W'(((s2_prod_y + (DSF_W + MV_W)'(128)) >>> 8) - $signed(s2_mv_col[1]));
      end
    end
  end

  // ==========================================================================
  // Spatial direct colZeroFlag per block
  // ==========================================================================
  // The vertical vector is compared unscaled, as clause 8.4.1.2.2 takes it.
  function automatic logic mv_small(input logic [MV_W-1:0] value);
    return ($signed(value) >= -1) && ($signed(value) <= 1);
  endfunction

  always_ff @(posedge clk) begin
    // Only the motion fields of a block entry matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    col_sel_t sel;
    /* verilator lint_on UNUSEDSIGNAL */
    if (!rst_n) col_zero <= '0;
    else begin
      for (int b = 0; b < 16; b++) begin
        sel = col_select(col_pair, col_yx(4'(b)));
        col_zero[b] <= !dpb[list1_slot].long_term && !sel.blk.intra && sel.blk.pred &&
            (sel.blk.ref_idx == '0) && mv_small(
            sel.blk.mv[0]
        ) && mv_small(
            sel.blk.mv[1]
        );
      end
    end
  end

endmodule
