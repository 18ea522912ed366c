// ============================================================================
// ids_mci_filt.sv : luma six-tap and chroma bilinear sample lanes
// ============================================================================

module ids_mci_filt
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned LANES = mci_pixels(SMALL)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               step_valid,
    input  step_t                                              step,
    input  ref_row_t [WIN_ROWS-1:0]                            rows,
    input  logic     [WIN_ROWS-1:0][HALF_COLS-1:0][TAP1_W-1:0] half,
    output logic                                               out_valid,
    output step_t                                              out_step,
    output logic     [   LANES-1:0]                            out_lane,
    output logic     [   LANES-1:0][          7:0]             out_pix
);

  // Lanes sit in slices of fixed output columns. The large build has two
  // slices, one per window row of a split step, and covers a partition row in
  // one chunk. The small build has one slice that steps over up to four
  // chunks.
  localparam int unsigned TAPS = 6;
  localparam int unsigned LANE_COLS = 3;
  localparam bit SPLIT = LANES == 16;
  localparam int unsigned SLICES = SPLIT ? 2 : 1;
  localparam int unsigned SLICE_LANES = LANES / SLICES;
  localparam int unsigned SLICE_COLS = SLICE_LANES + LANE_COLS - 1;
  localparam int unsigned CHUNKS = HALF_COLS / LANES;

  // ==========================================================================
  // Lane distribution
  // ==========================================================================
  // A slice takes six window rows from its group's row offset, and columns
  // from its first output column on, two further right for a horizontal luma
  // fraction. Lane k of the slice reads the slice columns k to k + 2, so no
  // lane selects its own columns.
  logic                                               split;
  logic  [       1:0]                                 chunk;
  logic                                               shift;
  logic  [SLICES-1:0][TAPS-1:0][ SLICE_COLS-1:0][7:0] slice_win;
  tap1_t [SLICES-1:0][TAPS-1:0][SLICE_LANES-1:0]      slice_half;
  logic  [ LANES-1:0]                                 lane_valid;

  assign split = step.group_valid[1];
  assign chunk = step.chunk & 2'(CHUNKS - 1);
  assign shift = !step.chroma && step.frac_x != 2'd0;

  // Columns are selected ahead of the row offset, on seven narrow rows, and
  // only by the column bits that a build can set.
  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      logic                                               off;
      logic     [         4:0]                            col;
      ref_row_t [WIN_ROWS-1:0]                            win_row;
      logic     [WIN_ROWS-1:0][HALF_COLS-1:0][TAP1_W-1:0] half_row;
      off = step.group_off[lane_group(split, LANES, s*SLICE_LANES)];
      col = lane_col(split, chunk, LANES, s * SLICE_LANES);
      for (int r = 0; r < WIN_ROWS; r++) begin
        win_row[r]  = rows[r];
        half_row[r] = half[r];
        for (int b = 0; b < 5; b++) begin
          if (col[b]) begin
            win_row[r]  = win_row[r] >> (8 << b);
            half_row[r] = half_row[r] >> (TAP1_W << b);
          end
        end
        if (shift) win_row[r] = win_row[r] >> 16;
      end
      for (int r = 0; r < TAPS; r++) begin
        slice_win[s][r]  = off ? win_row[r+1][SLICE_COLS-1:0] : win_row[r][SLICE_COLS-1:0];
        slice_half[s][r] = off ? half_row[r+1][SLICE_LANES-1:0] : half_row[r][SLICE_LANES-1:0];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic group;
      group = lane_group(split, LANES, i);
      lane_valid[i] = step.group_valid[group] && lane_col(split, chunk, LANES, i) < step.ncols;
    end
  end

  // ==========================================================================
  // Pipeline control
  // ==========================================================================
  logic  v1_valid;
  step_t v1_step;
  logic  v2_valid;
  step_t v2_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v1_valid  <= 1'b0;
      v2_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      v1_valid  <= step_valid;
      v2_valid  <= v1_valid;
      out_valid <= v2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) v1_step <= step;
  end

  always_ff @(posedge clk) begin
    if (v1_valid) v2_step <= v1_step;
  end

  always_ff @(posedge clk) begin
    if (v2_valid) out_step <= v2_step;
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  for (genvar i = 0; i < LANES; i++) begin : g_lane
    localparam int unsigned SLICE = i / SLICE_LANES;
    localparam int unsigned POSITION = i % SLICE_LANES;

    logic  [TAPS-1:0][LANE_COLS-1:0][7:0] lane_rows;
    tap1_t [TAPS-1:0]                     lane_half;

    always_comb begin
      for (int r = 0; r < TAPS; r++) begin
        lane_rows[r] = slice_win[SLICE][r][POSITION+:LANE_COLS];
        lane_half[r] = slice_half[SLICE][r][POSITION];
      end
    end

    ids_mci_filt_lane u_lane (
        .clk        (clk),
        .in_valid   (step_valid),
        .in_lane    (lane_valid[i]),
        .in_vertical(step.frac_y != 2'd0),
        .in_frac_cx (step.frac_cx),
        .in_rows    (lane_rows),
        .in_half    (lane_half),
        .v1_valid   (v1_valid),
        .frac_cy    (v1_step.frac_cy),
        .v2_valid   (v2_valid),
        .frac_x     (v2_step.frac_x),
        .frac_y     (v2_step.frac_y),
        .fill       (v2_step.fill),
        .chroma     (v2_step.chroma),
        .out_lane   (out_lane[i]),
        .out_pix    (out_pix[i])
    );
  end

endmodule
