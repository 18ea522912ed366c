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
    input  logic signed [    POC_W-1:0]             cur_poc,
    input  logic        [         15:0][SLOT_W-1:0] list0_slot,
    input  logic        [          4:0]             num_l0_minus1,
    input  logic        [   SLOT_W-1:0]             list1_slot,
    output logic                                    setup_done,
    input  logic                                    blk_valid,
    input  logic        [          3:0]             blk_index,
    // Only some fields of the shared record are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  col_blk_t                                blk_col,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    out_valid,
    output logic        [          3:0]             out_index,
    output logic        [REF_IDX_W-1:0]             out_ref0,
    output mv_t                                     out_mv0,
    output mv_t                                     out_mv1,
    input  col_rec_t                                col_rec,
    input  logic                                    inference,
    output logic        [         15:0]             col_zero
);

  localparam int unsigned TX_W = 16;
  localparam int unsigned DSF_W = 11;

  // ==========================================================================
  // tx = (16384 + |td / 2|) / td over td = -128..127, a constant table
  // ==========================================================================
  typedef logic signed [TX_W-1:0] tx_tab_t[256];

  function automatic tx_tab_t make_tx();
    tx_tab_t table_out;
    int      td;
    int      half;
    for (int i = 0; i < 256; i++) begin
      td = i - 128;
      half = (td < 0 ? -td : td) / 2;
      table_out[i] = (td == 0) ? TX_W'(0) : TX_W'((16384 + half) / td);
    end
    return table_out;
  endfunction

  localparam tx_tab_t TX = make_tx();

  // Only the POCs of the slot are used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [POC_W:0] frame_poc(input dpb_slot_t entry);
    return (entry.poc_top < entry.poc_bottom) ? (POC_W + 1)'(entry.poc_top) :
        (POC_W + 1)'(entry.poc_bottom);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [7:0] clip8(input logic signed [POC_W+1:0] value);
    if (value < -128) return -8'sd128;
    else if (value > 127) return 8'sd127;
    else return value[7:0];
  endfunction

  // ==========================================================================
  // DistScaleFactor per list 0 entry, one entry a cycle
  // ==========================================================================
  logic                              setup_busy;
  logic        [     4:0]            setup_index;
  logic                              stage_valid;
  logic        [     3:0]            stage_index;
  logic signed [     7:0]            stage_tb;
  logic signed [     7:0]            stage_td;
  logic                              stage_long;
  logic        [    15:0][DSF_W-1:0] dsf;
  logic        [    15:0]            use_col;
  logic signed [ POC_W:0]            poc0;
  logic signed [ POC_W:0]            poc1;
  logic signed [TX_W+8:0]            product;
  logic signed [TX_W+8:0]            scaled;
  logic                              tx_valid;
  logic        [     3:0]            tx_index;
  logic signed [     7:0]            tx_tb;
  logic signed [TX_W-1:0]            tx_q;
  logic                              tx_copy;

  assign poc0    = frame_poc(dpb[list0_slot[setup_index[3:0]]]);
  assign poc1    = frame_poc(dpb[list1_slot]);
  assign product = tx_tb * tx_q;
  assign scaled  = (product + 32) >>> 6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_busy  <= 1'b0;
      setup_done  <= 1'b0;
      setup_index <= '0;
      stage_valid <= 1'b0;
      stage_index <= '0;
      stage_tb    <= '0;
      stage_td    <= '0;
      stage_long  <= 1'b0;
      dsf         <= '0;
      use_col     <= '0;
      tx_valid    <= 1'b0;
      tx_index    <= '0;
      tx_tb       <= '0;
      tx_q        <= '0;
      tx_copy     <= 1'b0;
    end else begin
      stage_valid <= setup_busy;
      tx_valid    <= stage_valid;
      if (setup) begin
        setup_busy  <= 1'b1;
        setup_done  <= 1'b0;
        setup_index <= '0;
      end else if (setup_busy) begin
        stage_index <= setup_index[3:0];
        stage_tb    <= clip8((POC_W + 2)'(cur_poc) - (POC_W + 2)'(poc0));
        stage_td    <= clip8((POC_W + 2)'(poc1) - (POC_W + 2)'(poc0));
        stage_long  <= dpb[list0_slot[setup_index[3:0]]].long_term;
        setup_index <= setup_index + 1'b1;
        if (setup_index == 5'd15) setup_busy <= 1'b0;
      end
      // The table index is td + 128, which flips the sign bit.
      if (stage_valid) begin
        tx_index <= stage_index;
        tx_tb    <= stage_tb;
        tx_q     <= TX[{~stage_td[7], stage_td[6:0]}];
        tx_copy  <= stage_long || (stage_td == 0);
      end
      if (tx_valid) begin
        use_col[tx_index] <= tx_copy;
        if (scaled < -1024) dsf[tx_index] <= DSF_W'(-1024);
        else if (scaled > 1023) dsf[tx_index] <= DSF_W'(1023);
        else dsf[tx_index] <= DSF_W'(scaled);
        if (tx_index == 4'd15) setup_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Temporal direct, one block a cycle
  // ==========================================================================
  // Stage 1 maps the co-located reference to the lowest list 0 index that
  // holds the same picture, stage 2 multiplies, stage 3 rounds.
  logic                         s1_valid;
  logic        [           3:0] s1_index;
  logic        [           3:0] s1_ref0;
  mv_t                          s1_mv_col;
  logic                         s2_valid;
  logic        [           3:0] s2_index;
  logic        [           3:0] s2_ref0;
  mv_t                          s2_mv_col;
  logic                         s2_copy;
  logic signed [DSF_W+MV_W-1:0] s2_prod_x;
  logic signed [DSF_W+MV_W-1:0] s2_prod_y;
  logic        [           3:0] map_index;
  logic                         map_found;

  always_comb begin
    map_index = '0;
    map_found = 1'b0;
    for (int i = 15; i >= 0; i--) begin
      if ((5'(i) <= num_l0_minus1) && (list0_slot[i] == blk_col.slot)) begin
        map_index = 4'(i);
        map_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
      s1_valid <= blk_valid;
      s1_index <= blk_index;
      if (blk_col.intra || !blk_col.pred) begin
        s1_ref0   <= '0;
        s1_mv_col <= '0;
      end else begin
        s1_ref0   <= map_found ? map_index : 4'd0;
        s1_mv_col <= blk_col.mv;
      end

      s2_valid  <= s1_valid;
      s2_index  <= s1_index;
      s2_ref0   <= s1_ref0;
      s2_mv_col <= s1_mv_col;
      s2_copy   <= use_col[s1_ref0];
      s2_prod_x <= $signed(dsf[s1_ref0]) * $signed(s1_mv_col[0]);
      s2_prod_y <= $signed(dsf[s1_ref0]) * $signed(s1_mv_col[1]);

      out_valid <= s2_valid;
      out_index <= s2_index;
      out_ref0  <= REF_IDX_W'(s2_ref0);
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
  function automatic logic mv_small(input logic [MV_W-1:0] value);
    return ($signed(value) >= -1) && ($signed(value) <= 1);
  endfunction

  always_comb begin
    // Only the motion fields of a block entry matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    col_blk_t blk;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int b = 0; b < 16; b++) begin
      blk = inference ? col_rec[5*(b/4)] : col_rec[b];
      col_zero[b] = !dpb[list1_slot].long_term && !blk.intra && blk.pred &&
          (blk.ref_idx == '0) && mv_small(blk.mv[0]) && mv_small(blk.mv[1]);
    end
  end

endmodule
