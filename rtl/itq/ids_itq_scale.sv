// ============================================================================
// ids_itq_scale.sv : inverse scan, DC transforms and level scaling
// ============================================================================

module ids_itq_scale
  import ids_pkg::*;
  import ids_itq_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic     clk,
    input logic     rst_n,
    input scaling_t scaling,

    // Chunk read, data one cycle after the job
    input logic   rd_en,
    input job_t   rd_job,
    input chunk_t rd_data,

    // Scaled coefficients
    output logic                         out4_valid,
    output logic                         out8_valid,
    output coll_job_t                    out_job,
    output logic      [15:0][COEF_W-1:0] out_coef,

    output logic range_err
);

  localparam int unsigned BEATS = itq_cycles_per_blk(SMALL);
  localparam int unsigned LANES = 16 / BEATS;
  localparam int unsigned DC_W = COEF_W + 4;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [DC_W-1:0] wide_t;

  // One dimension of the 4x4 Hadamard transform, outputs 3..0
  function automatic logic [3:0][DC_W-1:0] hadamard4(input wide_t x0, input wide_t x1,
                                                     input wide_t x2, input wide_t x3);
    wide_t a, b, c, d;
    a = x0 + x1;
    b = x2 + x3;
    c = x0 - x1;
    d = x2 - x3;
    return {c + d, c - d, a - b, a + b};
  endfunction

  // ==========================================================================
  // P1: read data, inverse scan, LevelScale
  // ==========================================================================
  logic                           p1_valid_q;
  job_t                           p1_job_q;
  logic [       15:0][COEF_W-1:0] p1_raw;
  logic [       15:0][COEF_W-1:0] p1_value;
  logic [       15:0][  LS_W-1:0] p1_ls;
  logic [        2:0]             p1_m;
  logic [        3:0]             p1_e;
  logic [SHIFT_W-1:0]             p1_left;
  logic [SHIFT_W-1:0]             p1_right;
  logic                           p1_round;
  logic [        2:0]             p1_list4;

  always_ff @(posedge clk) begin
    if (!rst_n) p1_valid_q <= 1'b0;
    else p1_valid_q <= rd_en;
  end

  always_ff @(posedge clk) begin
    if (rd_en) p1_job_q <= rd_job;
  end

  assign p1_raw = p1_job_q.coded ? rd_data : '0;
  assign p1_m   = qp_mod6(p1_job_q.qp);
  assign p1_e   = qp_div6(p1_job_q.qp);

  always_comb begin
    case (p1_job_q.kind)
      JOB_CHROMA_DC, JOB_CHROMA_AC: p1_list4 = (p1_job_q.intra ? 3'd1 : 3'd4) + 3'(p1_job_q.cr);
      JOB_LUMA_DC: p1_list4 = 3'd0;
      default: p1_list4 = p1_job_q.intra ? 3'd0 : 3'd3;
    endcase
  end

  // DC blocks take the weight of position 0 in every lane
  logic [7:0] p1_dc_weight;
  logic [5:0] p1_dc_norm;

  assign p1_dc_weight = scaling.list4x4[p1_list4][0];
  assign p1_dc_norm   = {1'b0, norm4(p1_m, 1'b0, 1'b0)};

  // Lanes are raster positions for 4x4 kinds and scan positions otherwise.
  // An 8x8 lane meets at most eight matrix positions (four chunk rows, frame
  // and field scan), so its weight is selected among those entries only.
  for (genvar l = 0; l < 16; l++) begin : g_p1_lane
    logic [3:0]                frame_src;
    logic [3:0]                field_src;
    logic [1:0][1:0][3:0][7:0] weight8;
    logic [1:0][3:0][3:0]      mod8_all;
    logic [3:0]                mod8;
    logic [7:0]                weight;
    logic [5:0]                norm;

    assign frame_src = unscan4(1'b0, 4'(l));
    assign field_src = unscan4(1'b1, 4'(l));

    always_comb begin
      case (p1_job_q.kind)
        JOB_LUMA4, JOB_CHROMA_AC, JOB_LUMA_DC:
        p1_value[l] = p1_job_q.field ? p1_raw[field_src] : p1_raw[frame_src];
        default: p1_value[l] = p1_raw[l];
      endcase
    end

    for (genvar f = 0; f < 2; f++) begin : g_scan
      for (genvar r = 0; r < 4; r++) begin : g_row
        localparam logic [5:0] POS = (f == 1) ? FIELD8[4*l+r] : ZIGZAG8[4*l+r];

        assign mod8_all[f][r] = {POS[4:3], POS[1:0]};
        for (genvar m = 0; m < 2; m++) begin : g_list
          assign weight8[m][f][r] = scaling.list8x8[m][POS];
        end
      end
    end

    // Row and column of the position, modulo 4, for normAdjust8x8
    assign mod8 = mod8_all[p1_job_q.field][p1_job_q.row[1:0]];

    always_comb begin
      case (p1_job_q.kind)
        JOB_LUMA8: begin
          weight = weight8[!p1_job_q.intra][p1_job_q.field][p1_job_q.row[1:0]];
          norm   = norm8(p1_m, mod8[3:2], mod8[1:0]);
        end
        JOB_LUMA_DC, JOB_CHROMA_DC: begin
          weight = p1_dc_weight;
          norm   = p1_dc_norm;
        end
        JOB_PCM: begin
          weight = 8'd1;
          norm   = 6'd1;
        end
        default: begin
          weight = scaling.list4x4[p1_list4][l];
          norm   = {1'b0, norm4(p1_m, l[2], l[0])};
        end
      endcase
      p1_ls[l] = LS_W'(weight) * LS_W'(norm);
    end
  end

  // Shifts of the 4x4, 8x8 and DC scaling formulas
  always_comb begin
    p1_left  = '0;
    p1_right = '0;
    p1_round = 1'b1;
    case (p1_job_q.kind)
      JOB_LUMA4, JOB_CHROMA_AC: begin
        if (p1_e >= 4'd4) p1_left = SHIFT_W'(p1_e - 4'd4);
        else p1_right = SHIFT_W'(4'd4 - p1_e);
      end
      JOB_LUMA8, JOB_LUMA_DC: begin
        if (p1_e >= 4'd6) p1_left = SHIFT_W'(p1_e - 4'd6);
        else p1_right = SHIFT_W'(4'd6 - p1_e);
      end
      JOB_CHROMA_DC: begin
        p1_round = 1'b0;
        if (p1_e >= 4'd5) p1_left = SHIFT_W'(p1_e - 4'd5);
        else p1_right = SHIFT_W'(4'd5 - p1_e);
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // P2: DC transform, horizontal step
  // ==========================================================================
  logic                            p2_valid_q;
  job_t                            p2_job_q;
  logic  [       15:0][COEF_W-1:0] p2_value_q;
  logic  [       15:0][  LS_W-1:0] p2_ls_q;
  logic  [SHIFT_W-1:0]             p2_left_q;
  logic  [SHIFT_W-1:0]             p2_right_q;
  logic                            p2_round_q;
  wide_t [       15:0]             p2_value;

  always_ff @(posedge clk) begin
    if (!rst_n) p2_valid_q <= 1'b0;
    else p2_valid_q <= p1_valid_q;
  end

  always_ff @(posedge clk) begin
    if (p1_valid_q) begin
      p2_job_q   <= p1_job_q;
      p2_value_q <= p1_value;
      p2_ls_q    <= p1_ls;
      p2_left_q  <= p1_left;
      p2_right_q <= p1_right;
      p2_round_q <= p1_round;
    end
  end

  always_comb begin
    for (int l = 0; l < 16; l++) p2_value[l] = wide_t'(coef_t'(p2_value_q[l]));
    if (p2_job_q.kind == JOB_LUMA_DC) begin
      for (int i = 0; i < 4; i++) begin
        {p2_value[4*i+3], p2_value[4*i+2], p2_value[4*i+1], p2_value[4*i]} = hadamard4(
          wide_t'(coef_t'(p2_value_q[4*i])),
          wide_t'(coef_t'(p2_value_q[4*i+1])),
          wide_t'(coef_t'(p2_value_q[4*i+2])),
          wide_t'(coef_t'(p2_value_q[4*i+3]))
        );
      end
    end else if (p2_job_q.kind == JOB_CHROMA_DC) begin
      p2_value[0] = wide_t'(coef_t'(p2_value_q[0])) + wide_t'(coef_t'(p2_value_q[1]));
      p2_value[1] = wide_t'(coef_t'(p2_value_q[0])) - wide_t'(coef_t'(p2_value_q[1]));
      p2_value[2] = wide_t'(coef_t'(p2_value_q[2])) + wide_t'(coef_t'(p2_value_q[3]));
      p2_value[3] = wide_t'(coef_t'(p2_value_q[2])) - wide_t'(coef_t'(p2_value_q[3]));
    end
  end

  // ==========================================================================
  // P3: DC transform, vertical step and range
  // ==========================================================================
  logic                            p3_valid_q;
  job_t                            p3_job_q;
  wide_t [       15:0]             p3_value_q;
  logic  [       15:0][  LS_W-1:0] p3_ls_q;
  logic  [SHIFT_W-1:0]             p3_left_q;
  logic  [SHIFT_W-1:0]             p3_right_q;
  logic                            p3_round_q;
  wide_t [       15:0]             p3_full;
  logic  [       15:0][COEF_W-1:0] p3_value;
  logic                            p3_dc;
  logic                            p3_over;

  always_ff @(posedge clk) begin
    if (!rst_n) p3_valid_q <= 1'b0;
    else p3_valid_q <= p2_valid_q;
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_job_q   <= p2_job_q;
      p3_value_q <= p2_value;
      p3_ls_q    <= p2_ls_q;
      p3_left_q  <= p2_left_q;
      p3_right_q <= p2_right_q;
      p3_round_q <= p2_round_q;
    end
  end

  assign p3_dc = (p3_job_q.kind == JOB_LUMA_DC) || (p3_job_q.kind == JOB_CHROMA_DC);

  always_comb begin
    p3_full = p3_value_q;
    if (p3_job_q.kind == JOB_LUMA_DC) begin
      for (int j = 0; j < 4; j++) begin
        {p3_full[12+j], p3_full[8+j], p3_full[4+j], p3_full[j]} =
            hadamard4(p3_value_q[j], p3_value_q[4+j], p3_value_q[8+j], p3_value_q[12+j]);
      end
    end else if (p3_job_q.kind == JOB_CHROMA_DC) begin
      p3_full[0] = p3_value_q[0] + p3_value_q[2];
      p3_full[1] = p3_value_q[1] + p3_value_q[3];
      p3_full[2] = p3_value_q[0] - p3_value_q[2];
      p3_full[3] = p3_value_q[1] - p3_value_q[3];
    end
  end

  always_comb begin
    p3_over = 1'b0;
    for (int l = 0; l < 16; l++) begin
      p3_value[l] = sat16(40'(p3_full[l]));
      if (p3_dc && over16(40'(p3_full[l]))) p3_over = 1'b1;
    end
  end

  // ==========================================================================
  // P4: multiply, LANES per cycle over BEATS cycles
  // ==========================================================================
  // The sequencer spaces jobs BEATS cycles apart, so the P3 registers hold
  // still while the beats of one job run. Lane l takes positions l, l + LANES
  // and so on, one a beat, and keeps their products.
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  logic               p4_valid_q;
  // The job stays whole here, though qp, intra and coded are spent by now
  /* verilator lint_off UNUSEDSIGNAL */
  job_t               p4_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SHIFT_W-1:0] p4_left_q;
  logic [SHIFT_W-1:0] p4_right_q;
  logic               p4_round_q;
  logic               p4_dc_over_q;
  logic [ BEAT_W-1:0] beat_q;
  logic [ BEAT_W-1:0] beat;
  logic               beat_active;
  logic               beat_last;

  assign beat_active = p3_valid_q || (beat_q != '0);
  assign beat        = p3_valid_q ? '0 : beat_q;
  assign beat_last   = beat_active && (32'(beat) == BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q     <= '0;
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= beat_last;
      if (beat_last) beat_q <= '0;
      else if (beat_active) beat_q <= beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_last) begin
      p4_job_q     <= p3_job_q;
      p4_left_q    <= p3_left_q;
      p4_right_q   <= p3_right_q;
      p4_round_q   <= p3_round_q;
      p4_dc_over_q <= p3_over;
    end
  end

  // ==========================================================================
  // P4 and P5: scaling lanes
  // ==========================================================================
  logic [15:0][COEF_W-1:0] p5_level;
  logic [15:0]             p5_lane_over;
  logic                    p5_over;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [ BEATS-1:0][COEF_W-1:0] level;
    logic [ BEATS-1:0]             over;
    logic [COEF_W-1:0]             value;
    logic [  LS_W-1:0]             factor;

    assign value  = p3_value[32'(beat)*LANES+l];
    assign factor = p3_ls_q[32'(beat)*LANES+l];

    ids_itq_scale_lane #(
        .SMALL(SMALL)
    ) u_lane (
        .clk   (clk),
        .load  (beat_active),
        .beat  (beat),
        .value (value),
        .factor(factor),
        .left  (p4_left_q),
        .right (p4_right_q),
        .round (p4_round_q),
        .level (level),
        .over  (over)
    );

    for (genvar b = 0; b < BEATS; b++) begin : g_beat
      assign p5_level[b*LANES+l]     = level[b];
      assign p5_lane_over[b*LANES+l] = over[b];
    end
  end

  assign p5_over = |p5_lane_over;

  // ==========================================================================
  // P5: DC insertion and output
  // ==========================================================================
  logic [15:0][COEF_W-1:0]             dc_luma_q;
  logic [ 1:0][       3:0][COEF_W-1:0] dc_chroma_q;
  logic [15:0][COEF_W-1:0]             p5_coef;

  // DC values replace position 0 of the AC blocks
  always_comb begin
    p5_coef = p5_level;
    if (p4_job_q.kind == JOB_LUMA4 && p4_job_q.i16)
      p5_coef[0] = dc_luma_q[blk_raster(p4_job_q.blk)];
    if (p4_job_q.kind == JOB_CHROMA_AC) p5_coef[0] = dc_chroma_q[p4_job_q.cr][p4_job_q.blk[1:0]];
  end

  always_ff @(posedge clk) begin
    if (p4_valid_q && (p4_job_q.kind == JOB_LUMA_DC)) dc_luma_q <= p5_level;
    if (p4_valid_q && (p4_job_q.kind == JOB_CHROMA_DC)) begin
      dc_chroma_q[p4_job_q.cr] <= p5_level[3:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out4_valid <= 1'b0;
      out8_valid <= 1'b0;
      range_err  <= 1'b0;
    end else begin
      out4_valid <= p4_valid_q && ((p4_job_q.kind == JOB_LUMA4) || (p4_job_q.kind == JOB_CHROMA_AC));
      out8_valid <= p4_valid_q && ((p4_job_q.kind == JOB_LUMA8) || (p4_job_q.kind == JOB_PCM));
      range_err <= p4_valid_q && (p5_over || p4_dc_over_q);
    end
  end

  always_ff @(posedge clk) begin
    if (p4_valid_q) begin
      out_job.pcm    <= (p4_job_q.kind == JOB_PCM);
      out_job.chroma <= p4_job_q.blk[2];
      out_job.row    <= p4_job_q.row;
      out_job.half   <= p4_job_q.half;
      out_job.last   <= p4_job_q.last;
      out_job.field  <= p4_job_q.field;
      out_coef       <= p5_coef;
    end
  end

endmodule
