// ============================================================================
// ids_mbp.sv : macroblock parameters, motion derivation and concealment
// ============================================================================

module ids_mbp
  import ids_pkg::*;
  import ids_mbp_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
          ids_pic_if.mbp     pic,
          ids_slice_if.mbp   slice,
          ids_mbsyn_if.dst   syn,
          ids_nbctx_if.mbp   nb,
          ids_mbinfo_if.src  itq_info,
          ids_mbinfo_if.src  ipr_info,
          ids_dbfinfo_if.src dbf_info,
          ids_mvpart_if.src  ref_part,
          ids_mvpart_if.src  mci_part,
          ids_rd_if.client   col_rd,
          ids_wr_if.client   col_wr,
          ids_spill_if.store nbr_spill,
          ids_spill_if.store nbctx_spill
);

  localparam int unsigned TOK_DEPTH = 2;

  // ==========================================================================
  // Syntax intake and entropy neighbour context
  // ==========================================================================
  logic intake_valid;
  logic intake_ready;
  tok_t intake_tok;
  logic tok_valid;
  logic tok_ready;
  tok_t tok;

  ids_mbp_nbctx #(
      .SMALL(SMALL)
  ) u_nbctx (
      .clk      (clk),
      .rst_n    (rst_n),
      .pic_start(pic.start),
      .params   (pic.params),
      .syn      (syn),
      .nb       (nb),
      .tok_valid(intake_valid),
      .tok_ready(intake_ready),
      .tok      (intake_tok),
      .spill    (nbctx_spill)
  );

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  ids_fifo #(
      .WIDTH($bits(tok_t)),
      .DEPTH(TOK_DEPTH)
  ) u_tok_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (intake_valid),
      .in_ready (intake_ready),
      .in_data  (intake_tok),
      .out_valid(tok_valid),
      .out_ready(tok_ready),
      .out_data (tok),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Slice tables
  // ==========================================================================
  logic                                    release_valid;
  logic                                    release_bank;
  logic       [1:0][1:0][15:0][SLOT_W-1:0] entry_slot;
  logic                                    hint_valid;
  slice_hdr_t                              hint_hdr;

  ids_mbp_slice u_slice (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice        (slice),
      .release_valid(release_valid),
      .release_bank (release_bank),
      .entry_slot   (entry_slot),
      .hint_valid   (hint_valid),
      .hint_hdr     (hint_hdr)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic     job_valid;
  logic     job_ready;
  job_t     job;
  logic     eng_idle;
  err_vec_t ctl_err;

  // A slice bank is released only once its last result has left the engine
  // and the previous marker has left ids_mbp_out, so the slice end marker
  // follows every partition of the slice and no marker overwrites another.
  logic     eng_drained;
  logic     marker_busy;
  logic     marker_valid;
  logic     marker_bank;
  logic     marker_last;

  ids_mbp_ctl u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .pic_start    (pic.start),
      .params       (pic.params),
      .dpb          (pic.dpb),
      .cur_slot     (pic.desc.cur_slot),
      .tok_valid    (tok_valid),
      .tok_ready    (tok_ready),
      .tok          (tok),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .eng_idle     (eng_drained),
      .release_valid(release_valid),
      .release_bank (release_bank),
      .marker_valid (marker_valid),
      .marker_bank  (marker_bank),
      .marker_last  (marker_last),
      .err          (ctl_err),
      .concealed_mbs(pic.concealed_mbs)
  );

  // ==========================================================================
  // Motion, intra modes and QP
  // ==========================================================================
  logic                     col_need;
  logic                     col_pair;
  logic     [MB_ADDR_W-1:0] col_addr;
  logic     [   SLOT_W-1:0] col_slot;
  logic                     col_valid;
  col_rec_t [          1:0] col_rec;
  logic                     res_valid;
  logic                     res_ready;
  res_t                     res;

  ids_mbp_mvp #(
      .SMALL(SMALL)
  ) u_mvp (
      .clk       (clk),
      .rst_n     (rst_n),
      .pic_start (pic.start),
      .params    (pic.params),
      .dpb       (pic.dpb),
      .job_valid (job_valid),
      .job_ready (job_ready),
      .job       (job),
      .eng_idle  (eng_idle),
      .entry_slot(entry_slot),
      .col_need  (col_need),
      .col_pair  (col_pair),
      .col_addr  (col_addr),
      .col_slot  (col_slot),
      .col_valid (col_valid),
      .col_rec   (col_rec),
      .res_valid (res_valid),
      .res_ready (res_ready),
      .res       (res),
      .spill     (nbr_spill)
  );

  // ==========================================================================
  // Outputs and co-located records
  // ==========================================================================
  logic out_ready;
  logic colw_ready;
  logic colw_err;
  logic colr_err;
  logic [MB_ADDR_W:0] pic_mbs;

  assign res_ready   = out_ready && colw_ready;
  assign eng_drained = eng_idle && !res_valid && !marker_valid && !marker_busy;

  ids_mbp_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .res_valid   (res_valid && colw_ready),
      .res_ready   (out_ready),
      .res         (res),
      .marker_valid(marker_valid),
      .marker_bank (marker_bank),
      .marker_last (marker_last),
      .marker_busy (marker_busy),
      .itq_info    (itq_info),
      .ipr_info    (ipr_info),
      .dbf_info    (dbf_info),
      .ref_part    (ref_part),
      .mci_part    (mci_part)
  );

  ids_mbp_colw u_colw (
      .clk        (clk),
      .rst_n      (rst_n),
      .pic_start  (pic.start),
      .motion_base(pic.dpb[pic.desc.cur_slot].motion_base),
      .res_valid  (res_valid && out_ready),
      .res_ready  (colw_ready),
      .res        (res),
      .wr         (col_wr),
      .col_done   (pic.col_done),
      .axi_err    (colw_err)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) pic_mbs <= '0;
    else if (pic.start) pic_mbs <= (MB_ADDR_W + 1)'(pic.params.width_mbs * pic.params.height_mbs);
  end

  ids_mbp_colr #(
      .SMALL(SMALL)
  ) u_colr (
      .clk       (clk),
      .rst_n     (rst_n),
      .pic_start (pic.start),
      .pic_end   (pic.slices_done),
      .pic_mbs   (pic_mbs),
      .dpb       (pic.dpb),
      .hint_valid(hint_valid),
      .hint_hdr  (hint_hdr),
      .need      (col_need),
      .need_pair (col_pair),
      .need_addr (col_addr),
      .need_slot (col_slot),
      .rec_valid (col_valid),
      .rec       (col_rec),
      .rd        (col_rd),
      .done      (pic.col_rd_done),
      .axi_err   (colr_err)
  );

  // ==========================================================================
  // Errors
  // ==========================================================================
  // ids_axi counts the error responses of every client, so the co-located
  // ports do not report them a second time.
  /* verilator lint_off UNUSEDSIGNAL */
  logic col_err_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  assign col_err_seen = colw_err || colr_err;

  assign pic.mbp_err = ctl_err;

  // ==========================================================================
  // Picture end
  // ==========================================================================
  // The last marker leaves the sequencer on the edge that takes the picture
  // end. Every SLICE_DROP and MB_COUNT report of the picture is out by then.
  assign pic.slices_done = marker_valid && marker_last;

endmodule
