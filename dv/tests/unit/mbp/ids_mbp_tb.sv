// ============================================================================
// ids_mbp_tb.sv : flat-port wrapper of ids_mbp for the C++ unit test
// ============================================================================

module ids_mbp_tb
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Picture context
    input  logic                                    pic_start,
    input  logic        [     MB_X_W:0]             width_mbs,
    input  logic        [     MB_Y_W:0]             height_mbs,
    input  logic                                    mbaff,
    input  logic                                    direct_8x8_inference,
    input  logic                                    entropy_coding_mode,
    input  logic                                    constrained_intra_pred,
    input  logic signed [          6:0]             pic_init_qp_minus26,
    input  logic signed [          4:0]             chroma_qp_index_offset,
    input  logic signed [          4:0]             second_chroma_qp_index_offset,
    input  logic        [   SLOT_W-1:0]             cur_slot,
    input  logic        [NUM_SLOTS-1:0]             dpb_valid,
    input  logic        [NUM_SLOTS-1:0]             dpb_long_term,
    input  logic        [NUM_SLOTS-1:0]             dpb_ref,
    input  logic        [NUM_SLOTS-1:0][ POC_W-1:0] dpb_poc_top,
    input  logic        [NUM_SLOTS-1:0][ POC_W-1:0] dpb_poc_bottom,
    input  logic        [NUM_SLOTS-1:0][ADDR_W-1:0] dpb_motion_base,
    output logic                                    col_done,
    output logic                                    col_rd_done,
    output logic                                    slices_done,
    output err_vec_t                                mbp_err,
    output logic        [  MB_ADDR_W:0]             concealed_mbs,

    // Slice tables
    input  logic                          tab_valid,
    input  logic                          tab_bank,
    input  logic                          tab_list,
    input  logic [                   3:0] tab_idx,
    input  logic                          tab_entry_valid,
    input  logic [            SLOT_W-1:0] tab_slot,
    input  logic                          hdr_valid,
    input  logic [$bits(slice_hdr_t)-1:0] hdr,
    output logic                          mbp_release,
    output logic                          mbp_release_bank,

    // Syntax records
    input  logic                              syn_valid,
    output logic                              syn_ready,
    input  logic     [                   1:0] syn_kind,
    input  logic     [$bits(mb_syntax_t)-1:0] syn_mb,
    input  err_vec_t                          syn_err,
    input  logic     [         MB_ADDR_W-1:0] syn_next_mb,

    // Neighbour context
    input  logic                       nb_req_valid,
    output logic                       nb_req_ready,
    input  logic [      MB_ADDR_W-1:0] nb_req_mb_addr,
    input  logic                       nb_req_field,
    output logic                       nb_rsp_valid,
    output logic [$bits(nb_ctx_t)-1:0] nb_rsp,

    // Back-end records
    output logic                         itq_valid,
    input  logic                         itq_ready,
    output logic [ $bits(mb_info_t)-1:0] itq_data,
    output logic                         ipr_valid,
    input  logic                         ipr_ready,
    output logic [ $bits(mb_info_t)-1:0] ipr_data,
    output logic                         dbf_valid,
    input  logic                         dbf_ready,
    output logic [$bits(dbf_info_t)-1:0] dbf_data,
    output logic                         ref_valid,
    input  logic                         ref_ready,
    output logic [ $bits(mv_part_t)-1:0] ref_data,
    output logic                         mci_valid,
    input  logic                         mci_ready,
    output logic [ $bits(mv_part_t)-1:0] mci_data,

    // Co-located motion memory port
    output logic                  rd_req_valid,
    input  logic                  rd_req_ready,
    output logic [    ADDR_W-1:0] rd_req_addr,
    output logic [           3:0] rd_req_len,
    output logic [           4:0] rd_req_tag,
    input  logic                  rd_rsp_valid,
    input  logic [AXI_DATA_W-1:0] rd_rsp_data,
    input  logic                  rd_rsp_last,
    input  logic                  rd_rsp_err,
    input  logic [           4:0] rd_rsp_tag,
    output logic                  wr_req_valid,
    input  logic                  wr_req_ready,
    output logic [    ADDR_W-1:0] wr_req_addr,
    output logic [           3:0] wr_req_len,
    output logic [           4:0] wr_req_tag,
    output logic                  wr_dat_valid,
    input  logic                  wr_dat_ready,
    output logic [AXI_DATA_W-1:0] wr_dat_data,
    output logic [AXI_STRB_W-1:0] wr_dat_strb,
    output logic                  wr_dat_last,
    input  logic                  wr_rsp_valid,
    input  logic                  wr_rsp_err,
    input  logic [           4:0] wr_rsp_tag,

    // Record widths, checked against the test's own field tables
    output logic [15:0] w_mb_syntax,
    output logic [15:0] w_slice_hdr,
    output logic [15:0] w_nb_ctx,
    output logic [15:0] w_mb_info,
    output logic [15:0] w_dbf_info,
    output logic [15:0] w_mv_part,

    // Sequencer probes for the test's own case counts
    output logic marker_sent,
    output logic marker_wait,
    output logic gap_entry,
    output logic col_ahead
);

  assign w_mb_syntax = 16'($bits(mb_syntax_t));
  assign w_slice_hdr = 16'($bits(slice_hdr_t));
  assign w_nb_ctx    = 16'($bits(nb_ctx_t));
  assign w_mb_info   = 16'($bits(mb_info_t));
  assign w_dbf_info  = 16'($bits(dbf_info_t));
  assign w_mv_part   = 16'($bits(mv_part_t));

  ids_pic_if pic ();
  ids_slice_if slice ();
  ids_mbsyn_if syn ();
  ids_nbctx_if nb ();
  ids_mbinfo_if itq_info ();
  ids_mbinfo_if ipr_info ();
  ids_dbfinfo_if dbf_info ();
  ids_mvpart_if ref_part ();
  ids_mvpart_if mci_part ();
  ids_rd_if col_rd ();
  ids_wr_if col_wr ();

  // ==========================================================================
  // Picture context
  // ==========================================================================
  always_comb begin
    pic.start                                = pic_start;
    pic.active                               = 1'b1;
    pic.params                               = '0;
    pic.params.width_mbs                     = width_mbs;
    pic.params.height_mbs                    = height_mbs;
    pic.params.frame_mbs_only                = !mbaff;
    pic.params.mbaff                         = mbaff;
    pic.params.direct_8x8_inference          = direct_8x8_inference;
    pic.params.entropy_coding_mode           = entropy_coding_mode;
    pic.params.constrained_intra_pred        = constrained_intra_pred;
    pic.params.pic_init_qp_minus26           = pic_init_qp_minus26;
    pic.params.chroma_qp_index_offset        = chroma_qp_index_offset;
    pic.params.second_chroma_qp_index_offset = second_chroma_qp_index_offset;
    pic.scaling                              = '0;
    pic.desc                                 = '0;
    pic.desc.cur_slot                        = cur_slot;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      pic.dpb[i]             = '0;
      pic.dpb[i].valid       = dpb_valid[i];
      pic.dpb[i].long_term   = dpb_long_term[i];
      pic.dpb[i].ref_top     = dpb_ref[i];
      pic.dpb[i].ref_bottom  = dpb_ref[i];
      pic.dpb[i].poc_top     = dpb_poc_top[i];
      pic.dpb[i].poc_bottom  = dpb_poc_bottom[i];
      pic.dpb[i].motion_base = dpb_motion_base[i];
    end
  end

  assign col_done      = pic.col_done;
  assign col_rd_done   = pic.col_rd_done;
  assign slices_done   = pic.slices_done;
  assign mbp_err       = pic.mbp_err;
  assign concealed_mbs = pic.concealed_mbs;

  // ==========================================================================
  // Slice tables and syntax
  // ==========================================================================
  always_comb begin
    slice.tab_valid        = tab_valid;
    slice.tab_bank         = tab_bank;
    slice.tab_list         = tab_list;
    slice.tab_idx          = tab_idx;
    slice.tab_entry        = '0;
    slice.tab_entry.valid  = tab_entry_valid;
    slice.tab_entry.slot   = tab_slot;
    slice.hdr_valid        = hdr_valid;
    slice.hdr              = hdr;
    slice.mci_release      = 1'b0;
    slice.mci_release_bank = 1'b0;
  end

  assign mbp_release      = slice.mbp_release;
  assign mbp_release_bank = slice.mbp_release_bank;

  assign syn.valid        = syn_valid;
  assign syn.kind         = syn_kind_e'(syn_kind);
  assign syn.mb           = syn_mb;
  assign syn.hdr          = hdr;
  assign syn.err          = syn_err;
  assign syn.next_mb      = syn_next_mb;
  assign syn_ready        = syn.ready;

  assign nb.req_valid     = nb_req_valid;
  assign nb.req_mb_addr   = nb_req_mb_addr;
  assign nb.req_field     = nb_req_field;
  assign nb_req_ready     = nb.req_ready;
  assign nb_rsp_valid     = nb.rsp_valid;
  assign nb_rsp           = nb.rsp;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign itq_valid        = itq_info.valid;
  assign itq_info.ready   = itq_ready;
  assign itq_data         = itq_info.info;
  assign ipr_valid        = ipr_info.valid;
  assign ipr_info.ready   = ipr_ready;
  assign ipr_data         = ipr_info.info;
  assign dbf_valid        = dbf_info.valid;
  assign dbf_info.ready   = dbf_ready;
  assign dbf_data         = dbf_info.info;
  assign ref_valid        = ref_part.valid;
  assign ref_part.ready   = ref_ready;
  assign ref_data         = ref_part.part;
  assign mci_valid        = mci_part.valid;
  assign mci_part.ready   = mci_ready;
  assign mci_data         = mci_part.part;

  assign rd_req_valid     = col_rd.req_valid;
  assign col_rd.req_ready = rd_req_ready;
  assign rd_req_addr      = col_rd.req_addr;
  assign rd_req_len       = col_rd.req_len;
  assign rd_req_tag       = col_rd.req_tag;
  assign col_rd.rsp_valid = rd_rsp_valid;
  assign col_rd.rsp_data  = rd_rsp_data;
  assign col_rd.rsp_last  = rd_rsp_last;
  assign col_rd.rsp_err   = rd_rsp_err;
  assign col_rd.rsp_tag   = rd_rsp_tag;

  assign wr_req_valid     = col_wr.req_valid;
  assign col_wr.req_ready = wr_req_ready;
  assign wr_req_addr      = col_wr.req_addr;
  assign wr_req_len       = col_wr.req_len;
  assign wr_req_tag       = col_wr.req_tag;
  assign wr_dat_valid     = col_wr.dat_valid;
  assign col_wr.dat_ready = wr_dat_ready;
  assign wr_dat_data      = col_wr.dat_data;
  assign wr_dat_strb      = col_wr.dat_strb;
  assign wr_dat_last      = col_wr.dat_last;
  assign col_wr.rsp_valid = wr_rsp_valid;
  assign col_wr.rsp_err   = wr_rsp_err;
  assign col_wr.rsp_tag   = wr_rsp_tag;

  // ==========================================================================
  // Spill memory of the two line stores
  // ==========================================================================
  ids_spill_if nbr_spill ();
  ids_spill_if nbctx_spill ();

  ids_spill_model u_nbr_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .pic_start(pic_start),
      .spill    (nbr_spill.engine)
  );

  ids_spill_model u_nbctx_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .pic_start(pic_start),
      .spill    (nbctx_spill.engine)
  );

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  ids_mbp #(
      .SMALL(SMALL)
  ) u_mbp (
      .clk        (clk),
      .rst_n      (rst_n),
      .pic        (pic.mbp),
      .slice      (slice.mbp),
      .syn        (syn.dst),
      .nb         (nb.mbp),
      .itq_info   (itq_info.src),
      .ipr_info   (ipr_info.src),
      .dbf_info   (dbf_info.src),
      .ref_part   (ref_part.src),
      .mci_part   (mci_part.src),
      .col_rd     (col_rd.client),
      .col_wr     (col_wr.client),
      .nbr_spill  (nbr_spill.store),
      .nbctx_spill(nbctx_spill.store)
  );

  // ==========================================================================
  // Sequencer probes
  // ==========================================================================
  // A bank release that finds the engine empty but the previous marker still
  // in ids_mbp_out, so the release waits for that marker to leave.
  assign marker_sent = u_mbp.marker_valid;
  assign marker_wait = (u_mbp.u_ctl.state == u_mbp.u_ctl.ST_RELEASE) && u_mbp.eng_idle &&
      !u_mbp.res_valid && (u_mbp.u_ctl.held || (u_mbp.u_ctl.tok.kind == SYN_PIC_END)) &&
      (u_mbp.marker_valid || u_mbp.marker_busy);
  assign gap_entry = u_mbp.u_nbctx.gap_wr;

  // A single co-located record in use from one staging register while the
  // other holds the next record, the state in which a load must wait.
  assign col_ahead = u_mbp.u_colr.need && !u_mbp.u_colr.need_pair &&
      (u_mbp.u_colr.st_hit != '0) && (u_mbp.u_colr.st_valid == 2'b11) &&
      (u_mbp.u_colr.st_match_next != '0);

endmodule

// Line store order and ready checks on both stores of ids_mbp
bind ids_line_store ids_line_store_chk #(
    .SMALL(SMALL)
) u_line_store_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pic_start(pic_start),
    .width    (width),
    .wr_en    (wr_en),
    .wr_col   (wr_col),
    .wr_ready (wr_ready),
    .rd_en    (rd_en),
    .rd_ready (rd_ready),
    .put_valid(spill.put_valid),
    .put_recs (spill.put_recs)
);
