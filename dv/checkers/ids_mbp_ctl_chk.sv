// ============================================================================
// ids_mbp_ctl_chk.sv : slice markers and bank releases of the sequencer
// ============================================================================

module ids_mbp_ctl_chk
  import ids_pkg::*;
  import ids_mbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        pic_start,
    input pic_params_t params,

    input logic tok_valid,
    input logic tok_ready,
    input tok_t tok,

    input logic job_valid,
    input logic job_ready,
    input logic engine_idle,
    input logic res_valid,
    input logic res_ready,

    input logic release_valid,
    input logic release_bank,
    input logic marker_valid,
    input logic marker_bank,
    input logic marker_last,
    input logic marker_busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Jobs held by the engine and its result register
  // ==========================================================================
  logic        job_take;
  logic        res_take;
  logic [31:0] jobs_open;

  assign job_take = job_valid && job_ready;
  assign res_take = res_valid && res_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) jobs_open <= '0;
    else jobs_open <= jobs_open + 32'(job_take) - 32'(res_take);
  end

  // ==========================================================================
  // Picture, live slice bank and the marker each take owes
  // ==========================================================================
  logic in_pic;
  logic take_start;
  logic take_end;
  logic live;
  logic live_bank;
  logic owed;
  logic owed_release;
  logic owed_bank;
  logic owed_last;

  assign take_start = tok_valid && tok_ready && tok.kind == SYN_SLICE_START;
  assign take_end   = tok_valid && tok_ready && tok.kind == SYN_PIC_END;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pic <= 1'b0;
      live   <= 1'b0;
      owed   <= 1'b0;
    end else begin
      if (pic_start) in_pic <= 1'b1;
      else if (take_end) in_pic <= 1'b0;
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
  // What the proof assumes of the neighbours
  // ==========================================================================
  a_pic_start_idle :
  assert property (pic_start |-> !in_pic);

  a_tok_in_pic :
  assert property (tok_valid |-> (in_pic || tok.kind == SYN_PIC_END) && !pic_start);

  a_tok_held :
  assert property (tok_valid && !tok_ready |=> tok_valid && $stable(tok));

  a_params_held :
  assert property (in_pic |=> !in_pic || $stable(params));

  a_engine_idle :
  assert property (engine_idle && !res_valid |-> jobs_open == '0);

  a_result_owned :
  assert property (res_valid |-> jobs_open != '0);

  a_marker_held :
  assert property (!marker_valid && !marker_busy |=> !marker_busy);

  // ==========================================================================
  // Markers and releases
  // ==========================================================================
  // A marker leaves only when every job taken before it has left the result
  // register and no marker is held, so it follows every result of its slice.
  a_marker_drained :
  assert property (marker_valid |-> jobs_open == '0 && !res_valid && !marker_busy);

  a_marker_owed :
  assert property (marker_valid == owed);

  a_release_owed :
  assert property (release_valid == (owed && owed_release));

  a_marker_fields :
  assert property (marker_valid |-> marker_last == owed_last
                   && (!release_valid || marker_bank == owed_bank));

  a_release_bank :
  assert property (release_valid |-> release_bank == owed_bank);

endmodule
