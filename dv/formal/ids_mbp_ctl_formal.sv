// ============================================================================
// ids_mbp_ctl_formal.sv : ids_mbp_ctl slice marker proof harness
// ============================================================================

module ids_mbp_ctl_formal
  import ids_pkg::*;
  import ids_mbp_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 4,
    parameter int unsigned MAX_HEIGHT = 4,
    parameter int unsigned ENGINE_MAX = 3
) (
    input logic clk,
    input logic reset_request,

    input logic                        pic_start,
    input pic_params_t                 params,
    input dpb_slot_t   [NUM_SLOTS-1:0] dpb,
    input logic        [   SLOT_W-1:0] cur_slot,

    input logic tok_valid,
    input tok_t tok,

    input logic job_ready,
    input logic engine_idle,
    input logic finish,
    input logic res_take,
    input logic marker_bypass,
    input logic marker_leave
);

  localparam int unsigned COUNT_W = $clog2(ENGINE_MAX + 1);

  // ==========================================================================
  // Reset in the first cycle and at any later time
  // ==========================================================================
  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // ==========================================================================
  // Device under proof
  // ==========================================================================
  logic                   tok_ready;
  logic                   job_valid;
  job_t                   job;
  logic                   eng_drained;
  logic                   release_valid;
  logic                   release_bank;
  logic                   marker_valid;
  logic                   marker_bank;
  logic                   marker_last;
  err_vec_t               err;
  logic     [MB_ADDR_W:0] concealed_mbs;

  ids_mbp_ctl u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .pic_start    (pic_start),
      .params       (params),
      .dpb          (dpb),
      .cur_slot     (cur_slot),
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
      .err          (err),
      .concealed_mbs(concealed_mbs)
  );

  // ==========================================================================
  // Motion engine and its result register
  // ==========================================================================
  // The engine holds up to ENGINE_MAX jobs, moves one at a time into its
  // result register, and ids_mbp_out takes the result at any time. With its
  // result register empty, the engine reports idle only when it holds no job.
  logic [COUNT_W-1:0] in_engine;
  logic               res_valid;
  logic               job_take;
  logic               res_out;
  logic               res_in;

  assign job_take = job_valid && job_ready;
  assign res_out  = res_valid && res_take;
  assign res_in   = finish && in_engine != '0 && (!res_valid || res_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_engine <= '0;
      res_valid <= 1'b0;
    end else begin
      in_engine <= in_engine + COUNT_W'(job_take) - COUNT_W'(res_in);
      res_valid <= res_in || (res_valid && !res_out);
    end
  end

  // ==========================================================================
  // Marker held in ids_mbp_out
  // ==========================================================================
  logic marker_held;

  always_ff @(posedge clk) begin
    if (!rst_n) marker_held <= 1'b0;
    else if (marker_valid) marker_held <= !marker_bypass;
    else if (marker_leave) marker_held <= 1'b0;
  end

  // The sequencer's idle input, as ids_mbp forms it
  assign eng_drained = engine_idle && !res_valid && !marker_valid && !marker_held;

  // ==========================================================================
  // Picture, slice and token order from the intake
  // ==========================================================================
  // Tokens come between a picture start and the picture end. Only further
  // picture ends may follow until the next picture start, as after a record
  // past the last macroblock of the picture.
  logic                        in_pic;
  logic                        tok_take;
  logic                        take_start;
  logic                        take_end;
  pic_params_t                 params_q;
  dpb_slot_t   [NUM_SLOTS-1:0] dpb_q;
  logic        [   SLOT_W-1:0] cur_slot_q;
  logic                        tok_held;
  tok_t                        tok_q;

  assign tok_take   = tok_valid && tok_ready;
  assign take_start = tok_take && tok.kind == SYN_SLICE_START;
  assign take_end   = tok_take && tok.kind == SYN_PIC_END;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pic   <= 1'b0;
      tok_held <= 1'b0;
    end else begin
      if (pic_start) in_pic <= 1'b1;
      else if (take_end) in_pic <= 1'b0;
      tok_held <= tok_valid && !tok_ready;
    end
    params_q   <= params;
    dpb_q      <= dpb;
    cur_slot_q <= cur_slot;
    tok_q      <= tok;
  end

  always_comb begin
    if (rst_n) begin
      e_pic_start : assume (!pic_start || !in_pic);
      e_tok_in_pic : assume (!tok_valid || ((in_pic || tok.kind == SYN_PIC_END) && !pic_start));
      e_tok_held : assume (!tok_held || (tok_valid && tok == tok_q));
      e_params_held :
      assume (!in_pic || (params == params_q && dpb == dpb_q && cur_slot == cur_slot_q));
      e_width : assume (params.width_mbs >= 1 && params.width_mbs <= MAX_WIDTH);
      e_height : assume (params.height_mbs >= 1 && params.height_mbs <= MAX_HEIGHT);
      e_engine_full : assume (!(job_ready && in_engine == COUNT_W'(ENGINE_MAX)));
      e_engine_idle : assume (!(engine_idle && !res_valid) || in_engine == '0);
    end
  end

  // ==========================================================================
  // Live slice bank and the marker each take owes
  // ==========================================================================
  // A slice start taken while a slice is live owes that slice's bank a
  // release and a marker in the next cycle. The picture end owes the last
  // marker, with the release only when a slice is live. A further picture
  // end before the next picture start owes nothing.
  logic live;
  logic live_bank;
  logic owed;
  logic owed_release;
  logic owed_bank;
  logic owed_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
      owed <= 1'b0;
    end else begin
      owed <= (take_start && live) || (take_end && in_pic);
      if (take_start) begin
        live      <= 1'b1;
        live_bank <= tok.hdr.bank;
      end else if (take_end || pic_start) begin
        live <= 1'b0;
      end
    end
    owed_release <= live;
    owed_bank    <= live_bank;
    owed_last    <= take_end;
  end

  // ==========================================================================
  // Reach
  // ==========================================================================
  logic jobs_seen;
  logic markers_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_seen    <= 1'b0;
      markers_seen <= 1'b0;
    end else begin
      if (job_take) jobs_seen <= 1'b1;
      if (marker_valid) markers_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_release_after_job : cover (release_valid && jobs_seen && !marker_last);
      c_last_release : cover (release_valid && marker_last && jobs_seen);
      c_last_alone : cover (marker_valid && marker_last && !release_valid);
      c_second_marker : cover (marker_valid && markers_seen && jobs_seen);
      c_end_again : cover (take_end && !in_pic && markers_seen);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_marker_drained : assert (!marker_valid || (in_engine == '0 && !res_valid && !marker_held));
      p_marker_owed : assert (marker_valid == owed);
      p_release_owed : assert (release_valid == (owed && owed_release));
      p_marker_fields :
      assert (!marker_valid || (marker_last == owed_last && (!release_valid || marker_bank == owed_bank)));
      p_release_bank : assert (!release_valid || release_bank == owed_bank);
    end
  end

endmodule
