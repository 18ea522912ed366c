// ============================================================================
// ids_pic_if.sv : picture context, completion and error reporting
// ============================================================================

interface ids_pic_if;
  import ids_pkg::*;

  // ==========================================================================
  // Context from ids_cmd, stable from start until the next start
  // ==========================================================================
  logic start;  // one-cycle pulse, picture begins
  logic active;  // picture in flight
  pic_params_t params;
  scaling_t scaling;
  desc_t desc;
  dpb_slot_t [NUM_SLOTS-1:0] dpb;

  // ==========================================================================
  // Completion
  // ==========================================================================
  logic fe_done;  // ids_bsr: every NAL unit consumed
  logic col_done;  // ids_mbp: co-located writes responded
  logic col_rd_done;  // ids_mbp: co-located reads responded
  logic wb_done;  // ids_axi: pixel writes responded
  logic slices_done;  // ids_mbp: picture end taken, after every slice report

  // ==========================================================================
  // Picture status from ids_bsr (valid at fe_done)
  // ==========================================================================
  logic signed [31:0] poc_top;
  logic signed [31:0] poc_bottom;
  logic [15:0] frame_num;
  logic [1:0] nal_ref_idc;
  logic idr;
  logic [15:0] slice_count;
  logic [7:0] marking_flags;  // no_output_of_prior_pics, long_term_reference, adaptive, overflow
  logic [3:0] mmco_count;
  logic [11:0][2:0] mmco_op;
  logic [11:0][31:0] mmco_arg0;  // difference_of_pic_nums_minus1 or long_term_pic_num
  logic [11:0][7:0] mmco_arg1;  // long_term_frame_idx or max_long_term_frame_idx_plus1

  // ==========================================================================
  // Error pulses and counts by unit
  // ==========================================================================
  err_vec_t bsr_err;
  err_vec_t ent_err;
  err_vec_t mbp_err;
  err_vec_t itq_err;
  err_vec_t ref_err;
  err_vec_t axi_err;
  logic [MB_ADDR_W:0] concealed_mbs;  // ids_mbp, valid at col_done

  // ==========================================================================
  // Soft reset quiesce
  // ==========================================================================
  logic quiesce;  // ids_cmd: issue no new AR or AW
  logic idle;  // ids_axi: nothing outstanding

  modport cmd(
      output start,
      output active,
      output params,
      output scaling,
      output desc,
      output dpb,
      output quiesce,
      input fe_done,
      input col_done,
      input col_rd_done,
      input wb_done,
      input slices_done,
      input poc_top,
      input poc_bottom,
      input frame_num,
      input nal_ref_idc,
      input idr,
      input slice_count,
      input marking_flags,
      input mmco_count,
      input mmco_op,
      input mmco_arg0,
      input mmco_arg1,
      input bsr_err,
      input ent_err,
      input mbp_err,
      input itq_err,
      input ref_err,
      input axi_err,
      input concealed_mbs,
      input idle
  );

  modport bsr(
      input start,
      input active,
      input params,
      input desc,
      input dpb,
      output fe_done,
      output poc_top,
      output poc_bottom,
      output frame_num,
      output nal_ref_idc,
      output idr,
      output slice_count,
      output marking_flags,
      output mmco_count,
      output mmco_op,
      output mmco_arg0,
      output mmco_arg1,
      output bsr_err
  );

  modport ent(input start, input active, input params, output ent_err);

  modport mbp(
      input start,
      input active,
      input params,
      input desc,
      input dpb,
      output col_done,
      output col_rd_done,
      output slices_done,
      output mbp_err,
      output concealed_mbs
  );

  modport itq(input start, input active, input params, input scaling, output itq_err);

  modport cache(input start, input active, input params, input desc, input dpb, output ref_err);

  modport axi(
      input start,
      input active,
      input params,
      input desc,
      input dpb,
      input quiesce,
      output wb_done,
      output idle,
      output axi_err
  );

  // Read-only view for units that report nothing here
  modport user(input start, input active, input params, input desc, input dpb);
endinterface
