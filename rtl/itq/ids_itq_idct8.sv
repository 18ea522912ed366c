// ============================================================================
// ids_itq_idct8.sv : 8x8 inverse transform and I_PCM block gather
// ============================================================================

module ids_itq_idct8
  import ids_pkg::*;
  import ids_itq_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Scaled 8x8 chunks or I_PCM rows
    input  logic                    in_valid,
    input  logic                    in_pcm,
    input  logic                    in_chroma,
    input  logic [ 2:0]             in_row,
    input  logic                    in_half,
    input  logic                    in_last,
    input  logic                    in_field,
    input  logic [15:0][COEF_W-1:0] in_coef,
    output logic                    coll_free,

    // 4x4 blocks of each quadrant, in order
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [15:0][OUT_W-1:0] out_res,
    output logic                   out_coded,

    output logic range_err
);

  localparam int unsigned UNITS = SMALL ? 1 : 2;  // 1-D transforms per pass and cycle
  localparam int unsigned STEPS = 8 / UNITS;
  localparam int unsigned CNT_W = $clog2(STEPS);
  localparam int unsigned WIDE_W = COEF_W + 3;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef coef_t [7:0] vec8_t;

  // ==========================================================================
  // Pass control
  // ==========================================================================
  logic  [      1:0]                       coll_full_q;
  logic  [      1:0]                       coll_pcm;
  logic                                    coll_wr_q;
  logic                                    coll_rd_q;
  vec8_t [      1:0][UNITS-1:0]            coll_rows;

  logic                                    row_active_q;
  logic  [CNT_W-1:0]                       row_cnt_q;
  logic                                    row_src_q;
  logic                                    row_dst_q;
  logic                                    row_pcm_q;
  logic                                    row_start;
  logic                                    row_end;

  logic                                    col_active_q;
  logic  [CNT_W-1:0]                       col_cnt_q;
  logic                                    col_src_q;
  logic                                    col_dst_q;
  logic                                    col_pcm_q;
  logic                                    col_start;
  logic                                    col_end;

  vec8_t [      1:0][UNITS-1:0]            rb_cols;
  logic  [      1:0]                       rb_busy_q;
  logic  [      1:0]                       rb_ready_q;
  logic  [      1:0]                       rb_pcm_q;
  logic                                    rb_wr_q;
  logic                                    rb_rd_q;

  logic  [      1:0][     15:0][OUT_W-1:0] ob_res;
  logic  [      1:0]                       ob_busy_q;
  logic  [      1:0]                       ob_ready_q;
  logic                                    ob_wr_q;
  logic                                    ob_rd_q;
  logic  [      1:0]                       out_blk_q;
  logic                                    out_pop;
  logic                                    out_done;

  logic                                    r1_valid_q;
  logic                                    r1_last_q;
  logic  [CNT_W-1:0]                       r1_cnt_q;
  logic                                    r1_dst_q;

  logic                                    c1_valid_q;
  logic                                    c1_last_q;
  logic  [CNT_W-1:0]                       c1_cnt_q;
  logic                                    c1_dst_q;
  logic                                    c1_pcm_q;

  logic                                    rb_free;
  logic                                    ob_free;

  assign row_end   = row_active_q && (32'(row_cnt_q) == STEPS - 1);
  assign col_end   = col_active_q && (32'(col_cnt_q) == STEPS - 1);
  assign out_pop   = out_valid && out_ready;
  assign out_done  = out_pop && (out_blk_q == 2'd3);

  // A buffer freed in this cycle can be claimed in the same cycle
  assign rb_free   = !rb_busy_q[rb_wr_q] || (col_end && (col_src_q == rb_wr_q));
  assign ob_free   = !ob_busy_q[ob_wr_q] || (out_done && (ob_rd_q == ob_wr_q));
  assign row_start = (!row_active_q || row_end) && coll_full_q[coll_rd_q] && rb_free;
  assign col_start = (!col_active_q || col_end) && rb_ready_q[rb_rd_q] && ob_free;
  assign coll_free = row_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coll_full_q  <= '0;
      coll_wr_q    <= 1'b0;
      coll_rd_q    <= 1'b0;
      row_active_q <= 1'b0;
      row_cnt_q    <= '0;
      rb_busy_q    <= '0;
      rb_ready_q   <= '0;
      rb_wr_q      <= 1'b0;
      rb_rd_q      <= 1'b0;
      col_active_q <= 1'b0;
      col_cnt_q    <= '0;
      ob_busy_q    <= '0;
      ob_ready_q   <= '0;
      ob_wr_q      <= 1'b0;
      ob_rd_q      <= 1'b0;
      out_blk_q    <= '0;
    end else begin
      // Collect
      if (row_end) coll_full_q[row_src_q] <= 1'b0;
      if (in_valid && in_last) begin
        coll_full_q[coll_wr_q] <= 1'b1;
        coll_wr_q              <= !coll_wr_q;
      end

      // Row pass
      if (col_end) begin
        rb_busy_q[col_src_q]  <= 1'b0;
        rb_ready_q[col_src_q] <= 1'b0;
      end
      if (r1_valid_q && r1_last_q) rb_ready_q[r1_dst_q] <= 1'b1;
      if (row_start) begin
        row_active_q       <= 1'b1;
        row_cnt_q          <= '0;
        coll_rd_q          <= !coll_rd_q;
        rb_wr_q            <= !rb_wr_q;
        rb_busy_q[rb_wr_q] <= 1'b1;
      end else if (row_end) begin
        row_active_q <= 1'b0;
      end else if (row_active_q) begin
        row_cnt_q <= row_cnt_q + 1'b1;
      end

      // Column pass
      if (out_done) begin
        ob_busy_q[ob_rd_q]  <= 1'b0;
        ob_ready_q[ob_rd_q] <= 1'b0;
        ob_rd_q             <= !ob_rd_q;
      end
      if (c1_valid_q && c1_last_q) ob_ready_q[c1_dst_q] <= 1'b1;
      if (col_start) begin
        col_active_q       <= 1'b1;
        col_cnt_q          <= '0;
        rb_rd_q            <= !rb_rd_q;
        ob_wr_q            <= !ob_wr_q;
        ob_busy_q[ob_wr_q] <= 1'b1;
      end else if (col_end) begin
        col_active_q <= 1'b0;
      end else if (col_active_q) begin
        col_cnt_q <= col_cnt_q + 1'b1;
      end

      // Output
      if (out_pop) out_blk_q <= out_blk_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_start) begin
      row_src_q         <= coll_rd_q;
      row_dst_q         <= rb_wr_q;
      row_pcm_q         <= coll_pcm[coll_rd_q];
      rb_pcm_q[rb_wr_q] <= coll_pcm[coll_rd_q];
    end
    if (col_start) begin
      col_src_q <= rb_rd_q;
      col_dst_q <= ob_wr_q;
      col_pcm_q <= rb_pcm_q[rb_rd_q];
    end
  end

  // ==========================================================================
  // Collect buffers (scan order, or raster for I_PCM)
  // ==========================================================================
  for (genvar b = 0; b < 2; b++) begin : g_coll
    ids_itq_idct8_coll #(
        .SMALL(SMALL)
    ) u_coll (
        .clk      (clk),
        .wr_en    (in_valid && (coll_wr_q == 1'(b))),
        .in_pcm   (in_pcm),
        .in_chroma(in_chroma),
        .in_row   (in_row),
        .in_half  (in_half),
        .in_last  (in_last),
        .in_field (in_field),
        .in_coef  (in_coef),
        .rd_step  (row_cnt_q),
        .rd_rows  (coll_rows[b]),
        .pcm      (coll_pcm[b])
    );
  end

  // ==========================================================================
  // Row pass: e in the first stage, f and g in the second
  // ==========================================================================
  vec8_t [UNITS-1:0] row_in;
  vec8_t [UNITS-1:0] row_g;
  logic  [UNITS-1:0] row_unit_over;
  logic  [UNITS-1:0] row2_unit_over;
  logic              row_over;
  logic              row2_over;

  assign row_in = coll_rows[row_src_q];

  for (genvar u = 0; u < UNITS; u++) begin : g_row
    ids_itq_idct8_1d u_row (
        .clk        (clk),
        .load       (row_active_q),
        .bypass     (row_pcm_q),
        .in_x       (row_in[u]),
        .first_over (row_unit_over[u]),
        .out_y      (row_g[u]),
        .second_over(row2_unit_over[u])
    );
  end

  assign row_over  = |row_unit_over;
  assign row2_over = |row2_unit_over;

  always_ff @(posedge clk) begin
    if (!rst_n) r1_valid_q <= 1'b0;
    else r1_valid_q <= row_active_q;
  end

  always_ff @(posedge clk) begin
    if (row_active_q) begin
      r1_cnt_q  <= row_cnt_q;
      r1_last_q <= row_end;
      r1_dst_q  <= row_dst_q;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_rowbuf
    ids_itq_idct8_rowbuf #(
        .SMALL(SMALL)
    ) u_rowbuf (
        .clk    (clk),
        .wr_step(r1_cnt_q),
        .wr_en  (r1_valid_q && (r1_dst_q == 1'(b))),
        .wr_rows(row_g),
        .rd_step(col_cnt_q),
        .rd_cols(rb_cols[b])
    );
  end

  // ==========================================================================
  // Column pass: h in the first stage, k, m and rounding in the second
  // ==========================================================================
  vec8_t [UNITS-1:0]                 col_in;
  vec8_t [UNITS-1:0]                 col_m;
  logic  [UNITS-1:0]                 col_unit_over;
  logic  [UNITS-1:0]                 col2_unit_over;
  logic                              col_over;
  logic                              col2_over;
  logic  [UNITS-1:0][7:0][OUT_W-1:0] col_res;

  assign col_in = rb_cols[col_src_q];

  for (genvar u = 0; u < UNITS; u++) begin : g_col
    ids_itq_idct8_1d u_col (
        .clk        (clk),
        .load       (col_active_q),
        .bypass     (col_pcm_q),
        .in_x       (col_in[u]),
        .first_over (col_unit_over[u]),
        .out_y      (col_m[u]),
        .second_over(col2_unit_over[u])
    );
  end

  assign col_over  = |col_unit_over;
  assign col2_over = |col2_unit_over;

  always_ff @(posedge clk) begin
    if (!rst_n) c1_valid_q <= 1'b0;
    else c1_valid_q <= col_active_q;
  end

  always_ff @(posedge clk) begin
    if (col_active_q) begin
      c1_cnt_q  <= col_cnt_q;
      c1_last_q <= col_end;
      c1_dst_q  <= col_dst_q;
      c1_pcm_q  <= col_pcm_q;
    end
  end

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      for (int i = 0; i < 8; i++) begin
        col_res[u][i] = c1_pcm_q ? col_m[u][i][OUT_W-1:0] :
            OUT_W'((wide_t'(col_m[u][i]) + wide_t'(32)) >>> 6);
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_outbuf
    ids_itq_idct8_outbuf #(
        .SMALL(SMALL)
    ) u_outbuf (
        .clk    (clk),
        .wr_step(c1_cnt_q),
        .wr_en  (c1_valid_q && (c1_dst_q == 1'(b))),
        .wr_cols(col_res),
        .rd_blk (out_blk_q),
        .rd_res (ob_res[b])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) range_err <= 1'b0;
    else
      range_err <= (row_active_q && row_over) || (r1_valid_q && row2_over) ||
          (col_active_q && col_over) || (c1_valid_q && col2_over);
  end

  // ==========================================================================
  // Output blocks: top left, top right, bottom left, bottom right
  // ==========================================================================
  assign out_valid = ob_ready_q[ob_rd_q];
  assign out_res   = ob_res[ob_rd_q];
  assign out_coded = (out_res != '0);

endmodule
