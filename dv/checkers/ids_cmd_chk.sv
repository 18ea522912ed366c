// ============================================================================
// ids_cmd_chk.sv : APB, queue, picture sequence and soft reset assertions
// ============================================================================

module ids_cmd_chk
  import ids_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               psel,
    input logic                               penable,
    input logic                               pready,
    input logic                               pslverr,
    input logic                               irq,
    input logic        [            3:0]      irq_status,
    input logic        [            3:0]      irq_enable,
    input logic        [QUEUE_PTR_W-1:0]      queue_head,
    input logic        [QUEUE_PTR_W-1:0]      queue_tail,
    input logic                               soft_reset_req,
    input logic                               soft_reset_done,
    input logic                               core_rst_n,
    input logic                               start,
    input logic                               active,
    input logic                               slices_done,
    input logic                               col_rd_done,
    input err_vec_t                           mbp_err,
    input pic_params_t                        params,
    input desc_t                              desc,
    input scaling_t                           scaling,
    input dpb_slot_t   [  NUM_SLOTS-1:0]      dpb,
    input logic                               quiesce,
    input logic                               idle,
    input logic        [    NUM_ERR-1:0][3:0] err_inc,
    input logic                               status_req,
    input logic                               status_rsp,
    input logic                               pic_done,
    input logic        [           31:0]      pic_count,
    input logic                               pic_count_clear
);

  // ==========================================================================
  // APB
  // ==========================================================================
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_pslverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |=> !pready && !irq);

  // ==========================================================================
  // Interrupt and queue
  // ==========================================================================
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    3'(queue_tail - queue_head) <= 3'(QUEUE_DEPTH));

  a_head_on_status :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (queue_head != $past(
      queue_head
  )) |-> $past(
      status_rsp
  ) || $past(
      soft_reset_done
  ));

  // Head and PIC_DONE one cycle after the completion, PIC_COUNT one later
  a_head_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) pic_done |=> irq_status[0] && (queue_head == $past(
      queue_head
  ) + 1'b1));

  // rst_n is required in both cycles since the completion, because a reset
  // edge between them clears the counter and the increment.
  a_count_after_head :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $past(
      rst_n
  ) && $past(
      pic_done, 2
  ) && !$past(
      pic_count_clear
  ) && ($past(
      pic_count
  ) != '1) |-> pic_count == $past(
      pic_count
  ) + 1'b1);

  // ==========================================================================
  // Picture sequence
  // ==========================================================================
  a_start_opens :
  assert property (@(posedge clk) disable iff (!core_rst_n) start |-> active && !$past(active));

  a_context_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n) active && $past(
      active
  ) |-> $stable(
      params
  ) && $stable(
      desc
  ) && $stable(
      scaling
  ) && $stable(
      dpb
  ));

  a_status_after_picture :
  assert property (@(posedge clk) disable iff (!core_rst_n) status_req |-> !active);

  // The picture closes only after ids_mbp has taken its end, so every report
  // of ids_mbp falls inside its picture.
  logic slices_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || !core_rst_n || start) slices_taken <= 1'b0;
    else if (slices_done) slices_taken <= 1'b1;
  end

  a_close_after_slices :
  assert property (@(posedge clk) disable iff (!core_rst_n) $fell(active) |-> slices_taken);

  // Nor before the co-located reads are answered, whose error responses
  // belong to the picture.
  logic col_reads_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || !core_rst_n || start) col_reads_taken <= 1'b0;
    else if (col_rd_done) col_reads_taken <= 1'b1;
  end

  a_close_after_col_reads :
  assert property (@(posedge clk) disable iff (!core_rst_n) $fell(active) |-> col_reads_taken);

  a_mbp_report_in_picture :
  assert property (@(posedge clk) disable iff (!core_rst_n) mbp_err != '0 |-> active);

  // ==========================================================================
  // Soft reset
  // ==========================================================================
  a_core_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      core_rst_n
  ) |-> $past(
      idle
  ) && $past(
      quiesce
  ));

  a_quiesce_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset_req |-> quiesce);

  a_quiesce_through_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !core_rst_n && $past(rst_n) |-> quiesce);

  // ==========================================================================
  // Hardware reset
  // ==========================================================================
  // The decoding units keep their old state until the edge after a one-edge
  // hardware reset, so nothing may reach the error counters in that cycle.
  a_no_error_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> err_inc == '0);

endmodule
