// ============================================================================
// ids_itq.sv : residual buffer, inverse scan, scaling and transforms
// ============================================================================

module ids_itq
  import ids_pkg::*;
  import ids_itq_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
          ids_pic_if.itq    pic,
          ids_coef_if.itq   coef,
          ids_mbinfo_if.dst info,
          ids_resid_if.src  resid
);

  localparam int unsigned BLK_FIFO_DEPTH = 12;
  localparam int unsigned ORDER_FIFO_DEPTH = 4;
  localparam int unsigned QUAD_BUFFERS = 2;
  localparam int unsigned BLK_CNT_W = $clog2(BLK_FIFO_DEPTH + 1);
  localparam int unsigned BLK_FIFO_W = 16 * OUT_W + 1;
  localparam int unsigned ORDER_W = MB_ADDR_W + 2;

  // ==========================================================================
  // Residual buffer
  // ==========================================================================
  logic                      slot_valid;
  logic        [        1:0] slot_id;
  chunk_mask_t               slot_mask;
  logic                      slot_pcm;
  logic                      slot_pop;
  logic                      slot_release;
  logic                      rd_en;
  logic        [        1:0] rd_slot;
  logic        [CHUNK_W-1:0] rd_chunk;
  chunk_t                    rd_data;
  job_t                      rd_job;

  ids_itq_buf u_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (coef.wr_valid),
      .wr_ready    (coef.wr_ready),
      .wr_chunk    (coef.wr_chunk),
      .wr_data     (coef.wr_data),
      .commit      (coef.commit),
      .commit_mask (coef.commit_mask),
      .commit_pcm  (coef.commit_pcm),
      .discard     (coef.discard),
      .slot_valid  (slot_valid),
      .slot_id     (slot_id),
      .slot_mask   (slot_mask),
      .slot_pcm    (slot_pcm),
      .slot_pop    (slot_pop),
      .slot_release(slot_release),
      .rd_en       (rd_en),
      .rd_slot     (rd_slot),
      .rd_chunk    (rd_chunk),
      .rd_data     (rd_data)
  );

  // ==========================================================================
  // Sequencer and credits
  // ==========================================================================
  logic                 order_in_ready;
  logic                 order_in_valid;
  logic [MB_ADDR_W-1:0] order_in_mb_addr;
  logic                 order_in_luma8;
  logic                 order_in_chroma8;
  logic                 blk_take;
  logic                 quad_take;
  logic                 coll_free;
  logic                 blk_pop;
  logic [BLK_CNT_W-1:0] blk_cnt_q;
  logic [          1:0] quad_cnt_q;

  ids_itq_seq #(
      .SMALL(SMALL)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .info_valid   (info.valid),
      .info_ready   (info.ready),
      .info_resid   (info.info.resid),
      .info_mb_addr (info.info.mb_addr),
      .info_i16     (info.info.mb_class == MBC_I_16X16),
      .info_t8      (info.info.transform_8x8),
      .info_field   (info.info.field),
      .info_intra   (info.info.intra),
      .info_qp_y    (info.info.qp_y),
      .info_qp_cb   (info.info.qp_cb),
      .info_qp_cr   (info.info.qp_cr),
      .slot_valid   (slot_valid),
      .slot_id      (slot_id),
      .slot_mask    (slot_mask),
      .slot_pcm     (slot_pcm),
      .slot_pop     (slot_pop),
      .slot_release (slot_release),
      .order_ready  (order_in_ready),
      .order_valid  (order_in_valid),
      .order_mb_addr(order_in_mb_addr),
      .order_luma8  (order_in_luma8),
      .order_chroma8(order_in_chroma8),
      .blk_credit   (blk_cnt_q != BLK_CNT_W'(BLK_FIFO_DEPTH)),
      .quad_credit  (quad_cnt_q != 2'(QUAD_BUFFERS)),
      .blk_take     (blk_take),
      .quad_take    (quad_take),
      .rd_en        (rd_en),
      .rd_slot      (rd_slot),
      .rd_chunk     (rd_chunk),
      .rd_job       (rd_job)
  );

  // Blocks in flight to the block FIFO, and 8x8 quadrants not yet through
  // their collect buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_cnt_q  <= '0;
      quad_cnt_q <= '0;
    end else begin
      blk_cnt_q  <= blk_cnt_q + BLK_CNT_W'(blk_take) - BLK_CNT_W'(blk_pop);
      quad_cnt_q <= quad_cnt_q + 2'(quad_take) - 2'(coll_free);
    end
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================
  logic                         scale4_valid;
  logic                         scale8_valid;
  coll_job_t                    scale_job;
  logic      [15:0][COEF_W-1:0] scale_coef;
  logic                         scale_range;

  ids_itq_scale #(
      .SMALL(SMALL)
  ) u_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .scaling   (pic.scaling),
      .rd_en     (rd_en),
      .rd_job    (rd_job),
      .rd_data   (rd_data),
      .out4_valid(scale4_valid),
      .out8_valid(scale8_valid),
      .out_job   (scale_job),
      .out_coef  (scale_coef),
      .range_err (scale_range)
  );

  logic                   t4_valid;
  logic [15:0][OUT_W-1:0] t4_res;
  logic                   t4_coded;
  logic                   t4_range;

  ids_itq_idct4 u_idct4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale4_valid),
      .in_coef  (scale_coef),
      .out_valid(t4_valid),
      .out_res  (t4_res),
      .out_coded(t4_coded),
      .range_err(t4_range)
  );

  logic                   t8_valid;
  logic                   t8_ready;
  logic [15:0][OUT_W-1:0] t8_res;
  logic                   t8_coded;
  logic                   t8_range;

  ids_itq_idct8 #(
      .SMALL(SMALL)
  ) u_idct8 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale8_valid),
      .in_pcm   (scale_job.pcm),
      .in_chroma(scale_job.chroma),
      .in_row   (scale_job.row),
      .in_half  (scale_job.half),
      .in_last  (scale_job.last),
      .in_field (scale_job.field),
      .in_coef  (scale_coef),
      .coll_free(coll_free),
      .out_valid(t8_valid),
      .out_ready(t8_ready),
      .out_res  (t8_res),
      .out_coded(t8_coded),
      .range_err(t8_range)
  );

  // ==========================================================================
  // Block FIFO and output order
  // ==========================================================================
  logic                  blk_valid;
  logic [BLK_FIFO_W-1:0] blk_data;
  logic                  order_valid;
  logic                  order_pop;
  logic [   ORDER_W-1:0] order_data;
  logic [ MB_ADDR_W-1:0] order_mb_addr;
  logic                  order_luma8;
  logic                  order_chroma8;

  // Occupancy is tracked by the credit counters, so the FIFO counts and the
  // block FIFO's in_ready (high by the credit rule) are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ids_fifo #(
      .WIDTH(BLK_FIFO_W),
      .DEPTH(BLK_FIFO_DEPTH)
  ) u_blk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (t4_valid),
      .in_ready (),
      .in_data  ({t4_coded, t4_res}),
      .out_valid(blk_valid),
      .out_ready(blk_pop),
      .out_data (blk_data),
      .count    ()
  );

  ids_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_FIFO_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_in_valid),
      .in_ready (order_in_ready),
      .in_data  ({order_in_mb_addr, order_in_luma8, order_in_chroma8}),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_data),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign {order_mb_addr, order_luma8, order_chroma8} = order_data;

  // ==========================================================================
  // Output merge
  // ==========================================================================
  logic [BLK_W-1:0]            out_blk_q;
  logic                        from8;
  logic [     15:0][OUT_W-1:0] out_res;
  logic                        fire;

  assign from8         = (out_blk_q < BLK_W'(16)) ? order_luma8 : order_chroma8;

  assign resid.valid   = order_valid && (from8 ? t8_valid : blk_valid);
  assign resid.mb_addr = order_mb_addr;
  assign resid.blk     = out_blk_q;
  assign resid.pcm     = order_chroma8;
  assign resid.coded   = from8 ? t8_coded : blk_data[BLK_FIFO_W-1];
  assign out_res       = from8 ? t8_res : blk_data[BLK_FIFO_W-2:0];

  always_comb begin
    for (int p = 0; p < 16; p++) resid.res[p] = RESID_W'(signed'(out_res[p]));
  end

  assign fire      = resid.valid && resid.ready;
  assign t8_ready  = fire && from8;
  assign blk_pop   = fire && !from8;
  assign order_pop = fire && (out_blk_q == BLK_W'(23));

  always_ff @(posedge clk) begin
    if (!rst_n) out_blk_q <= '0;
    else if (fire) out_blk_q <= (out_blk_q == BLK_W'(23)) ? '0 : out_blk_q + 1'b1;
  end

  // ==========================================================================
  // Range errors
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic.itq_err <= '0;
    end else begin
      pic.itq_err            <= '0;
      pic.itq_err[ERR_RANGE] <= scale_range || t4_range || t8_range;
    end
  end

endmodule
