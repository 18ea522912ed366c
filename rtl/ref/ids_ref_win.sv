// ============================================================================
// ids_ref_win.sv : partition fetch windows and window row beats
// ============================================================================

module ids_ref_win
  import ids_pkg::*;
  import ids_ref_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [MB_X_W:0] width_mbs,

    // Partitions
    input  logic     part_valid,
    output logic     part_ready,
    input  mv_part_t part,

    // Beats
    output logic  beat_valid,
    input  logic  beat_ready,
    output beat_t beat
);

  localparam int unsigned WIN_FIFO_DEPTH = 4;
  localparam int unsigned WIN_FIFO_CNT_W = $clog2(WIN_FIFO_DEPTH + 1);

  // ==========================================================================
  // Window enumeration: list 0 luma, list 0 chroma, list 1 luma, list 1 chroma
  // ==========================================================================
  // Macroblock address, weights and flags are left to ids_mci
  /* verilator lint_off UNUSEDSIGNAL */
  mv_part_t       cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           cur_valid;
  logic     [3:0] pending;
  logic     [1:0] pick;
  logic           pick_last;
  logic           s1_ready;

  always_comb begin
    pick = 2'd0;
    for (int i = 3; i >= 0; i--) begin
      if (pending[i]) pick = 2'(i);
    end
  end

  assign pick_last  = (pending & ~(4'b0001 << pick)) == 4'b0000;
  // No partition is taken while the unit is in reset
  assign part_ready = rst_n && (!cur_valid || (s1_ready && pick_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      pending   <= '0;
    end else begin
      if (part_valid && part_ready) begin
        cur_valid <= part.pred != 2'b00;
        pending   <= {{2{part.pred[1]}}, {2{part.pred[0]}}};
      end else if (cur_valid && s1_ready) begin
        pending <= pending & ~(4'b0001 << pick);
        if (pick_last) cur_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid && part_ready) cur <= part;
  end

  // ==========================================================================
  // S1: window origin and extent
  // ==========================================================================
  logic                     list;
  logic                     chroma;
  logic signed [  MV_W-1:0] mvx;
  logic signed [  MV_W-1:0] mvy;
  logic signed [  MV_W-1:0] mvcy;
  logic                     frac_x;
  logic                     frac_y;
  logic        [       4:0] w;
  logic        [       4:0] h;
  coord_t                   px;
  coord_t                   py;
  coord_t                   cpx;
  coord_t                   cpy;
  logic signed [       2:0] field_offset;

  logic                     s1_valid;
  logic        [SLOT_W-1:0] s1_slot;
  logic                     s1_field;
  logic                     s1_parity;
  logic                     s1_chroma;
  coord_t                   s1_xa;
  coord_t                   s1_xb;
  coord_t                   s1_y0;
  logic        [       4:0] s1_rows;
  logic                     s1_narrow;
  logic                     s2_ready;

  assign list = pick[1];
  assign chroma = pick[0];
  assign mvx = cur.mv[list][0];
  assign mvy = cur.mv[list][1];
  assign frac_x = mvx[1:0] != 2'd0;
  assign frac_y = mvy[1:0] != 2'd0;
  assign w = {cur.w4, 2'b00};
  assign h = {cur.h4, 2'b00};

  // Field macroblocks of MBAFF address rows of one field
  assign px = coord_t'({cur.mb_x, 4'd0}) + coord_t'({cur.x4, 2'd0});
  assign cpx = coord_t'({cur.mb_x, 3'd0}) + coord_t'({cur.x4, 1'd0});
  assign py  = cur.field ? coord_t'({cur.mb_y[MB_Y_W-1:1], 4'd0}) + coord_t'({cur.y4, 2'd0})
                         : coord_t'({cur.mb_y, 4'd0}) + coord_t'({cur.y4, 2'd0});
  assign cpy = cur.field ? coord_t'({cur.mb_y[MB_Y_W-1:1], 3'd0}) + coord_t'({cur.y4, 1'd0})
                         : coord_t'({cur.mb_y, 3'd0}) + coord_t'({cur.y4, 1'd0});

  // Chroma vector of a field macroblock reading the opposite parity
  always_comb begin
    field_offset = 3'sd0;
    if (cur.field && cur.bottom && !cur.ref_parity[list]) field_offset = 3'sd2;
    if (cur.field && !cur.bottom && cur.ref_parity[list]) field_offset = -3'sd2;
  end
  assign mvcy = mvy + MV_W'(field_offset);

  assign s1_ready = !s1_valid || s2_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_ready) s1_valid <= cur_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_ready && cur_valid) begin
      s1_slot   <= cur.slot[list];
      s1_field  <= cur.field;
      s1_parity <= cur.ref_parity[list];
      s1_chroma <= chroma;
      if (!chroma) begin
        s1_xa     <= px + coord_t'(mvx >>> 2) - (frac_x ? coord_t'(2) : coord_t'(0));
        s1_xb     <= px + coord_t'(mvx >>> 2) + coord_t'(w) + (frac_x ? coord_t'(2) : coord_t'(-1));
        s1_y0     <= py + coord_t'(mvy >>> 2) - (frac_y ? coord_t'(2) : coord_t'(0));
        s1_rows   <= h + (frac_y ? 5'd5 : 5'd0);
        s1_narrow <= (w + (frac_x ? 5'd5 : 5'd0)) <= 5'd13;
      end else begin
        s1_xa     <= cpx + coord_t'(mvx >>> 3);
        s1_xb     <= cpx + coord_t'(mvx >>> 3) + coord_t'(w[4:1]);
        s1_y0     <= cpy + coord_t'(mvcy >>> 3);
        s1_rows   <= h[4:1] + 5'd1;
        s1_narrow <= (w + 5'd2) <= 5'd13;
      end
    end
  end

  // ==========================================================================
  // S2: horizontal clamping and data stage placement
  // ==========================================================================
  // Coordinates are in units: bytes for luma, CbCr pairs for chroma.
  logic    [12:0] umax;
  logic    [12:0] xs_u;
  logic    [12:0] xe_u;
  logic    [ 8:0] xs_word;
  logic    [ 8:0] xe_word;
  logic    [12:0] ws_u;
  coord_t         dc_full;
  window_t        s2_win;
  logic           s2_valid;
  logic           fifo_in_ready;

  always_comb begin
    umax = s1_chroma ? {1'b0, width_mbs, 3'd0} - 13'd1 : {width_mbs, 4'd0} - 13'd1;

    if (s1_xa < 0) xs_u = '0;
    else if (s1_xa > coord_t'(umax)) xs_u = umax;
    else xs_u = 13'(s1_xa);

    if (s1_xb < 0) xe_u = '0;
    else if (s1_xb > coord_t'(umax)) xe_u = umax;
    else xe_u = 13'(s1_xb);

    xs_word = s1_chroma ? xs_u[11:3] : xs_u[12:4];
    xe_word = s1_chroma ? xe_u[11:3] : xe_u[12:4];
    ws_u = s1_chroma ? {xs_u[12:3], 3'd0} : {xs_u[12:4], 4'd0};
    dc_full = s1_xa - coord_t'(ws_u);
  end

  assign s2_ready = !s2_valid || fifo_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (s2_ready) s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_ready && s1_valid) begin
      s2_win.slot     <= s1_slot;
      s2_win.field    <= s1_field;
      s2_win.parity   <= s1_parity;
      s2_win.y0       <= s1_y0;
      s2_win.rows     <= s1_rows;
      s2_win.narrow   <= s1_narrow;
      s2_win.x.chroma <= s1_chroma;
      s2_win.x.lo     <= 6'(xs_u - ws_u);
      s2_win.x.hi     <= 6'(xe_u - ws_u);
      if (dc_full < -32) s2_win.x.dc <= -6'sd32;
      else if (dc_full > 31) s2_win.x.dc <= 6'sd31;
      else s2_win.x.dc <= 6'(dc_full);
      s2_win.x.wb0    <= xs_word[1:0];
      s2_win.x.nwords <= 2'(xe_word - xs_word);
      s2_win.x.band   <= xs_word[7:2];
      s2_win.x.need_b <= xe_word[7:2] != xs_word[7:2];
    end
  end

  // ==========================================================================
  // Window queue and row beats
  // ==========================================================================
  window_t                      win;
  logic                         win_valid;
  logic                         win_pop;
  logic    [               4:0] row;
  logic    [               4:0] rows_left;

  // The stages ahead of the queue check its ready, not its count
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [WIN_FIFO_CNT_W-1:0] win_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ids_fifo #(
      .WIDTH($bits(window_t)),
      .DEPTH(WIN_FIFO_DEPTH)
  ) u_win_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid),
      .in_ready (fifo_in_ready),
      .in_data  (s2_win),
      .out_valid(win_valid),
      .out_ready(win_pop),
      .out_data (win),
      .count    (win_count)
  );

  assign rows_left   = win.rows - row;
  assign beat_valid  = win_valid;
  assign beat.slot   = win.slot;
  assign beat.field  = win.field;
  assign beat.parity = win.parity;
  assign beat.y      = win.y0 + coord_t'(row);
  assign beat.two    = win.narrow && rows_left >= 5'd2;
  assign beat.last   = rows_left == (beat.two ? 5'd2 : 5'd1);
  assign beat.x      = win.x;
  assign win_pop     = beat_valid && beat_ready && beat.last;

  always_ff @(posedge clk) begin
    if (!rst_n) row <= '0;
    else if (beat_valid && beat_ready) row <= beat.last ? 5'd0 : row + (beat.two ? 5'd2 : 5'd1);
  end

endmodule
