// ============================================================================
// ids_mci_wgt.sv : slice tables, bank release and prediction weights
// ============================================================================

module ids_mci_wgt
  import ids_pkg::*;
  import ids_mci_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pic_start,

    // Slice table broadcast
    input  logic             tab_valid,
    input  logic             tab_bank,
    input  logic             tab_list,
    input  logic       [3:0] tab_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ref_entry_t       tab_entry,      // slot and valid serve ids_mbp only
    input  logic             hdr_valid,
    input  slice_hdr_t       hdr,            // weights, POCs and bank only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             release_valid,
    output logic             release_bank,

    // Partitions in, contexts out
    input  logic     part_valid,
    output logic     part_ready,
    input  mv_part_t part,
    output logic     ctx_valid,
    input  logic     ctx_ready,
    output ctx_t     ctx
);

  localparam int unsigned CTX_DEPTH = 8;
  localparam int unsigned STAGES = 5;

  // Temporal scaling table
  localparam tx_table_t TX = tx_table();

  // ==========================================================================
  // Slice table copy
  // ==========================================================================
  typedef struct packed {
    logic                    long_term;
    logic signed [POC_W-1:0] poc_top;
    logic signed [POC_W-1:0] poc_bottom;
    logic signed [8:0]       luma_weight;
    logic signed [7:0]       luma_offset;
    logic signed [8:0]       cb_weight;
    logic signed [7:0]       cb_offset;
    logic signed [8:0]       cr_weight;
    logic signed [7:0]       cr_offset;
  } entry_t;

  typedef struct packed {
    weight_mode_e            mode;
    logic [2:0]              luma_log_wd;
    logic [2:0]              chroma_log_wd;
    logic signed [POC_W-1:0] poc_top;
    logic signed [POC_W-1:0] poc_bottom;
  } bank_hdr_t;

  entry_t               tab_write;
  entry_t    [1:0]      entry_rd;
  bank_hdr_t [1:0]      bank_hdr;
  logic                 fire;
  logic      [1:0][3:0] entry_idx;

  assign tab_write = '{
          long_term: tab_entry.long_term,
          poc_top: tab_entry.poc_top,
          poc_bottom: tab_entry.poc_bottom,
          luma_weight: tab_entry.luma_weight,
          luma_offset: tab_entry.luma_offset,
          cb_weight: tab_entry.cb_weight,
          cb_offset: tab_entry.cb_offset,
          cr_weight: tab_entry.cr_weight,
          cr_offset: tab_entry.cr_offset
      };

  // Field macroblocks address the frame list with refIdx >> 1
  for (genvar l = 0; l < 2; l++) begin : g_list
    assign entry_idx[l] = part.field ? part.ref_idx[l][4:1] : part.ref_idx[l][3:0];

    ids_ram_1r1w #(
        .WIDTH($bits(entry_t)),
        .DEPTH(32)
    ) u_table (
        .clk    (clk),
        .wr_en  (tab_valid && tab_list == 1'(l)),
        .wr_addr({tab_bank, tab_idx}),
        .wr_data(tab_write),
        .rd_en  (fire),
        .rd_addr({part.bank, entry_idx[l]}),
        .rd_data(entry_rd[l])
    );
  end

  always_ff @(posedge clk) begin
    if (hdr_valid) begin
      bank_hdr[hdr.bank].mode          <= hdr.weight_mode;
      bank_hdr[hdr.bank].luma_log_wd   <= hdr.luma_log2_wd;
      bank_hdr[hdr.bank].chroma_log_wd <= hdr.chroma_log2_wd;
      bank_hdr[hdr.bank].poc_top       <= hdr.poc_top;
      bank_hdr[hdr.bank].poc_bottom    <= hdr.poc_bottom;
    end
  end

  // ==========================================================================
  // Bank release
  // ==========================================================================
  // A bank is live from its header to the marker of its slice, or to the
  // last marker of the picture. Concealed records of a slice can trail its
  // header by any amount, also in the bank of the slice before when a slice
  // was dropped, so no other record and no slice type ends a bank early.
  logic [1:0] live;
  logic [1:0] release_pending;
  logic       marker;

  assign marker = part.pred == 2'b00 && !part.conceal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live            <= '0;
      release_pending <= '0;
      release_valid   <= 1'b0;
      release_bank    <= 1'b0;
    end else begin
      logic [1:0] live_n;
      logic [1:0] pend_n;
      live_n = live;
      pend_n = release_pending;

      release_valid <= 1'b0;
      if (pend_n != 2'b00) begin
        release_valid <= 1'b1;
        release_bank  <= !pend_n[0];
        pend_n[!pend_n[0]] = 1'b0;
      end

      if (hdr_valid) live_n[hdr.bank] = 1'b1;

      if (fire && marker) begin
        if (live_n[part.bank]) begin
          live_n[part.bank] = 1'b0;
          pend_n[part.bank] = 1'b1;
        end
        if (part.pic_last) begin
          pend_n = pend_n | live_n;
          live_n = '0;
        end
      end

      if (pic_start) begin
        live_n = '0;
        pend_n = '0;
      end

      live            <= live_n;
      release_pending <= pend_n;
    end
  end

  // ==========================================================================
  // P1: picture order counts of the current picture and both references
  // ==========================================================================
  logic [$clog2(CTX_DEPTH+1)-1:0] ctx_count;
  logic [             STAGES-1:0] stage_valid;

  // No partition is taken while the unit is in reset
  assign part_ready = rst_n && 32'(ctx_count) + 32'($countones(stage_valid)) < CTX_DEPTH;
  assign fire       = part_valid && part_ready;

  function automatic logic signed [POC_W-1:0] min_poc(input logic signed [POC_W-1:0] a,
                                                      input logic signed [POC_W-1:0] b);
    return a < b ? a : b;
  endfunction

  mv_part_t  p1_part;
  bank_hdr_t p1_hdr;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[0] <= 1'b0;
    else stage_valid[0] <= fire && !marker;
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      p1_part <= part;
      p1_hdr  <= bank_hdr[part.bank];
    end
  end

  // ==========================================================================
  // P2: distances tb and td
  // ==========================================================================
  logic signed [POC_W-1:0] poc_cur;
  logic signed [POC_W-1:0] poc_ref0;
  logic signed [POC_W-1:0] poc_ref1;
  mv_part_t                p2_part;
  bank_hdr_t               p2_hdr;
  entry_t      [      1:0] p2_entry;
  logic signed [  POC_W:0] p2_tb_full;
  logic signed [  POC_W:0] p2_td_full;

  assign poc_cur = p1_part.field ? (p1_part.bottom ? p1_hdr.poc_bottom : p1_hdr.poc_top) : min_poc(
      p1_hdr.poc_top, p1_hdr.poc_bottom
  );
  assign poc_ref0 = p1_part.field ? (p1_part.ref_parity[0] ? entry_rd[0].poc_bottom
                                                           : entry_rd[0].poc_top)
                                  : min_poc(
      entry_rd[0].poc_top, entry_rd[0].poc_bottom
  );
  assign poc_ref1 = p1_part.field ? (p1_part.ref_parity[1] ? entry_rd[1].poc_bottom
                                                           : entry_rd[1].poc_top)
                                  : min_poc(
      entry_rd[1].poc_top, entry_rd[1].poc_bottom
  );

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[1] <= 1'b0;
    else stage_valid[1] <= stage_valid[0];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      p2_part    <= p1_part;
      p2_hdr     <= p1_hdr;
      p2_entry   <= entry_rd;
      p2_tb_full <= (POC_W + 1)'(poc_cur) - (POC_W + 1)'(poc_ref0);
      p2_td_full <= (POC_W + 1)'(poc_ref1) - (POC_W + 1)'(poc_ref0);
    end
  end

  // ==========================================================================
  // P3: clipped distances and tx
  // ==========================================================================
  mv_part_t          p3_part;
  bank_hdr_t         p3_hdr;
  entry_t      [1:0] p3_entry;
  logic signed [7:0] p3_tb;
  tx_t               p3_tx;
  logic              p3_td_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[2] <= 1'b0;
    else stage_valid[2] <= stage_valid[1];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      p3_part    <= p2_part;
      p3_hdr     <= p2_hdr;
      p3_entry   <= p2_entry;
      p3_tb      <= clip_dist(p2_tb_full);
      p3_tx      <= TX[$unsigned(clip_dist(p2_td_full))];
      p3_td_zero <= p2_td_full == '0;
    end
  end

  // ==========================================================================
  // P4: DistScaleFactor
  // ==========================================================================
  // Records travel whole; synthesis drops the fields no stage reads
  /* verilator lint_off UNUSEDSIGNAL */
  mv_part_t                p4_part;
  bank_hdr_t               p4_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t      [      1:0] p4_entry;
  logic signed [DSF_W-1:0] p4_dsf;
  logic                    p4_td_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[3] <= 1'b0;
    else stage_valid[3] <= stage_valid[2];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      p4_part    <= p3_part;
      p4_hdr     <= p3_hdr;
      p4_entry   <= p3_entry;
      p4_td_zero <= p3_td_zero;
      p4_dsf     <= dist_scale(p3_tb, p3_tx);
    end
  end

  // ==========================================================================
  // P5: weights by mode
  // ==========================================================================
  logic signed  [8:0] implicit_w1;
  logic               implicit_default;
  logic               bi;
  logic               single_l1;
  weight_mode_e       mode;
  ctx_t               ctx_in;

  assign implicit_w1 = 9'(p4_dsf >>> 2);
  assign implicit_default = p4_td_zero || p4_entry[0].long_term || p4_entry[1].long_term
                          || implicit_w1 < -64 || implicit_w1 > 128;
  assign bi = p4_part.pred == 2'b11;
  assign single_l1 = p4_part.pred == 2'b10;
  assign mode = p4_part.conceal ? WEIGHT_NONE : p4_hdr.mode;

  function automatic wgt_t default_wgt(input logic is_bi);
    wgt_t w;
    w.log_wd = 3'd0;
    w.w0     = 9'sd1;
    w.w1     = is_bi ? 9'sd1 : 9'sd0;
    w.o0     = '0;
    w.o1     = '0;
    return w;
  endfunction

  function automatic wgt_t explicit_wgt(
      input logic is_bi, input logic first_l1, input logic [2:0] log_wd,
      input logic signed [8:0] w_l0, input logic signed [7:0] o_l0, input logic signed [8:0] w_l1,
      input logic signed [7:0] o_l1);
    wgt_t w;
    w.log_wd = log_wd;
    w.w0     = first_l1 ? w_l1 : w_l0;
    w.o0     = first_l1 ? o_l1 : o_l0;
    w.w1     = is_bi ? w_l1 : 9'sd0;
    w.o1     = is_bi ? o_l1 : 8'sd0;
    return w;
  endfunction

  always_comb begin
    wgt_t implicit_w;
    implicit_w.log_wd = 3'd5;
    implicit_w.w0     = implicit_default ? 9'sd32 : 9'sd64 - implicit_w1;
    implicit_w.w1     = implicit_default ? 9'sd32 : implicit_w1;
    implicit_w.o0     = '0;
    implicit_w.o1     = '0;

    ctx_in            = '0;
    ctx_in.mb_addr    = p4_part.mb_addr;
    ctx_in.x4         = p4_part.x4;
    ctx_in.y4         = p4_part.y4;
    ctx_in.w4         = p4_part.w4;
    ctx_in.h4         = p4_part.h4;
    ctx_in.pred       = p4_part.pred;
    ctx_in.fill       = p4_part.pred == 2'b00;
    ctx_in.mb_last    = p4_part.mb_last;
    for (int l = 0; l < 2; l++) begin
      logic [MV_W-1:0] mvy_c;
      mvy_c = p4_part.mv[l][1];
      if (p4_part.field && p4_part.bottom && !p4_part.ref_parity[l]) mvy_c = mvy_c + MV_W'(2);
      if (p4_part.field && !p4_part.bottom && p4_part.ref_parity[l]) mvy_c = mvy_c - MV_W'(2);
      ctx_in.frac_x[l]  = p4_part.mv[l][0][1:0];
      ctx_in.frac_y[l]  = p4_part.mv[l][1][1:0];
      ctx_in.frac_cx[l] = p4_part.mv[l][0][2:0];
      ctx_in.frac_cy[l] = mvy_c[2:0];
    end

    unique case (mode)
      WEIGHT_EXPLICIT: begin
        ctx_in.luma = explicit_wgt(
          bi,
          single_l1,
          p4_hdr.luma_log_wd,
          p4_entry[0].luma_weight,
          p4_entry[0].luma_offset,
          p4_entry[1].luma_weight,
          p4_entry[1].luma_offset
        );
        ctx_in.cb = explicit_wgt(
          bi,
          single_l1,
          p4_hdr.chroma_log_wd,
          p4_entry[0].cb_weight,
          p4_entry[0].cb_offset,
          p4_entry[1].cb_weight,
          p4_entry[1].cb_offset
        );
        ctx_in.cr = explicit_wgt(
          bi,
          single_l1,
          p4_hdr.chroma_log_wd,
          p4_entry[0].cr_weight,
          p4_entry[0].cr_offset,
          p4_entry[1].cr_weight,
          p4_entry[1].cr_offset
        );
      end
      WEIGHT_IMPLICIT: begin
        ctx_in.luma = bi ? implicit_w : default_wgt(1'b0);
        ctx_in.cb   = ctx_in.luma;
        ctx_in.cr   = ctx_in.luma;
      end
      default: begin
        ctx_in.luma = default_wgt(bi);
        ctx_in.cb   = ctx_in.luma;
        ctx_in.cr   = ctx_in.luma;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[4] <= 1'b0;
    else stage_valid[4] <= stage_valid[3];
  end

  ctx_t p5_ctx;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) p5_ctx <= ctx_in;
  end

  // ==========================================================================
  // Context queue
  // ==========================================================================
  // The credit in part_ready keeps a place for every record in flight.
  /* verilator lint_off UNUSEDSIGNAL */
  logic ctx_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ids_fifo #(
      .WIDTH($bits(ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[4]),
      .in_ready (ctx_in_ready),
      .in_data  (p5_ctx),
      .out_valid(ctx_valid),
      .out_ready(ctx_ready),
      .out_data (ctx),
      .count    (ctx_count)
  );

endmodule
