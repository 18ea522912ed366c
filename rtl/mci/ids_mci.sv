// ============================================================================
// ids_mci.sv : inter prediction, interpolation and weighting
// ============================================================================

module ids_mci
  import ids_pkg::*;
  import ids_mci_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
          ids_pic_if.user   pic,
          ids_slice_if.mci  slice,
          ids_mvpart_if.dst part,
          ids_refpix_if.dst ref_pix,
          ids_pred_if.src   pred
);

  localparam int unsigned LANES = mci_pixels(SMALL);

  // ==========================================================================
  // Slice tables and weights
  // ==========================================================================
  logic ctx_valid;
  logic ctx_ready;
  ctx_t ctx;

  ids_mci_wgt u_wgt (
      .clk          (clk),
      .rst_n        (rst_n),
      .pic_start    (pic.start),
      .tab_valid    (slice.tab_valid),
      .tab_bank     (slice.tab_bank),
      .tab_list     (slice.tab_list),
      .tab_idx      (slice.tab_idx),
      .tab_entry    (slice.tab_entry),
      .hdr_valid    (slice.hdr_valid),
      .hdr          (slice.hdr),
      .release_valid(slice.mci_release),
      .release_bank (slice.mci_release_bank),
      .part_valid   (part.valid),
      .part_ready   (part.ready),
      .part         (part.part),
      .ctx_valid    (ctx_valid),
      .ctx_ready    (ctx_ready),
      .ctx          (ctx)
  );

  // ==========================================================================
  // Sequencing and window rows
  // ==========================================================================
  logic                  shift;
  logic                  shift_two;
  logic  [          1:0] slot_free;
  logic                  slot_open;
  logic                  slot_open_index;
  logic  [MB_ADDR_W-1:0] slot_open_mb_addr;
  logic                  step_valid;
  step_t                 step;

  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  beat_error;
  /* verilator lint_on UNUSEDSIGNAL */

  ids_mci_seq #(
      .SMALL(SMALL)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_valid        (ctx_valid),
      .ctx_ready        (ctx_ready),
      .ctx              (ctx),
      .pix_valid        (ref_pix.valid),
      .pix_ready        (ref_pix.ready),
      .pix_two          (ref_pix.two),
      .pix_last         (ref_pix.last),
      .shift            (shift),
      .shift_two        (shift_two),
      .slot_free        (slot_free),
      .slot_open        (slot_open),
      .slot_open_index  (slot_open_index),
      .slot_open_mb_addr(slot_open_mb_addr),
      .step_valid       (step_valid),
      .step             (step),
      .beat_error       (beat_error)
  );

  ref_row_t [WIN_ROWS-1:0]                            rows;
  logic     [WIN_ROWS-1:0][HALF_COLS-1:0][TAP1_W-1:0] half;

  ids_mci_rows u_rows (
      .clk      (clk),
      .shift    (shift),
      .shift_two(shift_two),
      .rows_in  (ref_pix.rows),
      .rows     (rows),
      .half     (half)
  );

  // ==========================================================================
  // Interpolation and weighting
  // ==========================================================================
  logic                   filt_valid;
  step_t                  filt_step;
  logic  [LANES-1:0]      filt_lane;
  logic  [LANES-1:0][7:0] filt_pix;

  ids_mci_filt #(
      .SMALL(SMALL)
  ) u_filt (
      .clk       (clk),
      .rst_n     (rst_n),
      .step_valid(step_valid),
      .step      (step),
      .rows      (rows),
      .half      (half),
      .out_valid (filt_valid),
      .out_step  (filt_step),
      .out_lane  (filt_lane),
      .out_pix   (filt_pix)
  );

  logic [1:0]                     wr_valid;
  logic                           wr_slot;
  logic [1:0][BUF_ROW_W-1:0]      wr_row;
  logic [1:0][         15:0][7:0] wr_data;
  logic [1:0][          3:0]      wr_mask;
  logic                           done_valid;
  logic                           done_slot;

  ids_mci_wp #(
      .SMALL(SMALL)
  ) u_wp (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (filt_valid),
      .in_step   (filt_step),
      .in_lane   (filt_lane),
      .in_pix    (filt_pix),
      .wr_valid  (wr_valid),
      .wr_slot   (wr_slot),
      .wr_row    (wr_row),
      .wr_data   (wr_data),
      .wr_mask   (wr_mask),
      .done_valid(done_valid),
      .done_slot (done_slot)
  );

  // ==========================================================================
  // Prediction buffer
  // ==========================================================================
  ids_mci_buf u_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_free   (slot_free),
      .open_valid  (slot_open),
      .open_slot   (slot_open_index),
      .open_mb_addr(slot_open_mb_addr),
      .done_valid  (done_valid),
      .done_slot   (done_slot),
      .wr_valid    (wr_valid),
      .wr_slot     (wr_slot),
      .wr_row      (wr_row),
      .wr_data     (wr_data),
      .wr_mask     (wr_mask),
      .pred        (pred)
  );

endmodule
