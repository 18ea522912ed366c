// ============================================================================
// ids_mci_wp.sv : bi-prediction averaging and weighted sample prediction
// ============================================================================

module ids_mci_wp
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned LANES = mci_pixels(SMALL)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input step_t                  in_step,
    input logic  [LANES-1:0]      in_lane,
    input logic  [LANES-1:0][7:0] in_pix,

    // Row writes into the prediction buffer
    output logic [1:0]                     wr_valid,
    output logic                           wr_slot,
    output logic [1:0][BUF_ROW_W-1:0]      wr_row,
    output logic [1:0][         15:0][7:0] wr_data,
    output logic [1:0][         15:0]      wr_mask,
    output logic                           done_valid,
    output logic                           done_slot
);

  typedef logic signed [8:0] offset_t;

  // First-list samples of a bi-predicted partition, by buffer row and column
  logic  [BUF_ROWS-1:0][15:0][7:0] first_list;

  // ==========================================================================
  // W0: first-list samples of the same positions
  // ==========================================================================
  logic                            w0_valid;
  step_t                           w0_step;
  logic  [   LANES-1:0]            w0_lane;
  logic  [   LANES-1:0][ 7:0]      w0_pix;
  logic  [   LANES-1:0][ 7:0]      w0_first;

  always_ff @(posedge clk) begin
    if (!rst_n) w0_valid <= 1'b0;
    else w0_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      w0_step <= in_step;
      w0_lane <= in_lane;
      w0_pix  <= in_pix;
      for (int i = 0; i < LANES; i++) begin
        logic       group;
        logic [3:0] col;
        logic [3:0] byte_index;
        group      = lane_group(in_step.group_valid[1], LANES, i);
        col        = 4'(lane_col(in_step.group_valid[1], in_step.chunk, LANES, i));
        byte_index = in_step.xbase + col;
        w0_first[i] <= first_list[in_step.group_row[group]][byte_index];
      end
    end
  end

  // ==========================================================================
  // W1: products and rounding term
  // ==========================================================================
  logic                     w1_valid;
  // Steps travel whole; synthesis drops the fields no stage reads
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                    w1_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [LANES-1:0]      w1_lane;
  logic    [LANES-1:0][7:0] w1_pix;
  wsum_t   [LANES-1:0]      w1_sum;
  logic    [LANES-1:0][3:0] w1_shift;
  offset_t [LANES-1:0]      w1_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) w1_valid <= 1'b0;
    else w1_valid <= w0_valid;
  end

  always_ff @(posedge clk) begin
    if (w0_valid) begin
      w1_step <= w0_step;
      w1_lane <= w0_lane;
      w1_pix  <= w0_pix;
      for (int i = 0; i < LANES; i++) begin
        logic  cr_lane;
        wgt_t  wgt;
        wsum_t p0w0;
        wsum_t p1w0;
        wsum_t p1w1;
        cr_lane = lane_col(w0_step.group_valid[1], w0_step.chunk, LANES, i) % 2 == 1;
        wgt     = (w0_step.chroma && cr_lane) ? w0_step.wgt_b : w0_step.wgt_a;
        p0w0    = wsum_t'($signed({1'b0, w0_first[i]})) * wsum_t'(wgt.w0);
        p1w0    = wsum_t'($signed({1'b0, w0_pix[i]})) * wsum_t'(wgt.w0);
        p1w1    = wsum_t'($signed({1'b0, w0_pix[i]})) * wsum_t'(wgt.w1);
        if (w0_step.combine) begin
          w1_sum[i]    <= p0w0 + p1w1 + (wsum_t'(1) <<< wgt.log_wd);
          w1_shift[i]  <= 4'(wgt.log_wd) + 4'd1;
          w1_offset[i] <= (offset_t'(wgt.o0) + offset_t'(wgt.o1) + 9'sd1) >>> 1;
        end else begin
          w1_sum[i]    <= p1w0 + (wgt.log_wd != 3'd0 ? wsum_t'(1) <<< (wgt.log_wd - 3'd1) : wsum_t'(0));
          w1_shift[i] <= 4'(wgt.log_wd);
          w1_offset[i] <= offset_t'(wgt.o0);
        end
      end
    end
  end

  // ==========================================================================
  // W2: shift, offset, clip and row writes
  // ==========================================================================
  logic [LANES-1:0][7:0] result;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      wsum_t v;
      v = (w1_sum[i] >>> w1_shift[i]) + wsum_t'(w1_offset[i]);
      if (v < 0) result[i] = 8'd0;
      else if (v > 255) result[i] = 8'd255;
      else result[i] = 8'(v);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid   <= '0;
      done_valid <= 1'b0;
    end else begin
      wr_valid   <= (w1_valid && !w1_step.store_l0) ? w1_step.group_valid : 2'b00;
      done_valid <= w1_valid && w1_step.mb_done;
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid) begin
      wr_slot   <= w1_step.slot;
      done_slot <= w1_step.slot;
      wr_row    <= w1_step.group_row;
      wr_data   <= '0;
      wr_mask   <= '0;
      for (int i = 0; i < LANES; i++) begin
        logic       group;
        logic [3:0] col;
        logic [3:0] byte_index;
        group      = lane_group(w1_step.group_valid[1], LANES, i);
        col        = 4'(lane_col(w1_step.group_valid[1], w1_step.chunk, LANES, i));
        byte_index = w1_step.xbase + col;
        if (w1_lane[i]) begin
          wr_data[group][byte_index] <= result[i];
          wr_mask[group][byte_index] <= 1'b1;
        end
      end
    end
  end

  // First-list samples skip weighting and wait for the second list
  always_ff @(posedge clk) begin
    if (w1_valid && w1_step.store_l0) begin
      for (int i = 0; i < LANES; i++) begin
        logic       group;
        logic [3:0] col;
        logic [3:0] byte_index;
        group      = lane_group(w1_step.group_valid[1], LANES, i);
        col        = 4'(lane_col(w1_step.group_valid[1], w1_step.chunk, LANES, i));
        byte_index = w1_step.xbase + col;
        if (w1_lane[i]) first_list[w1_step.group_row[group]][byte_index] <= w1_pix[i];
      end
    end
  end

endmodule
