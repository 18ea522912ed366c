// ============================================================================
// ids_bsr_chk.sv : bitstream reader port and invariant assertions
// ============================================================================

module ids_bsr_chk
  import ids_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              pic_start,
    input logic              fe_done,
    input logic              rd_req_valid,
    input logic              rd_req_ready,
    input logic [ADDR_W-1:0] rd_req_addr,
    input logic [       3:0] rd_req_len,
    input logic [       4:0] rd_req_tag,
    input logic              rd_rsp_valid,
    input logic              rd_rsp_last,
    input logic [       4:0] rd_rsp_tag,
    input logic              bits_start,
    input logic              bits_valid,
    input logic [      63:0] bits_window,
    input logic [       6:0] bits_avail,
    input logic              bits_advance,
    input logic              bits_done,
    input logic              bits_pic_end,
    input logic              tab_valid,
    input logic              tab_bank,
    input logic              hdr_valid,
    input logic              hdr_bank,
    input logic              mbp_release,
    input logic              mbp_release_bank,
    input logic              mci_release,
    input logic              mci_release_bank,
    input logic              hdr_rd_req,
    input logic              pwt_rd_req,
    input logic              buffer_write,
    input logic              buffer_write_filled,
    input logic [       5:0] buffer_used,
    input logic [       7:0] window_fill,
    input logic              byte_take,
    input logic              byte_valid
);

  localparam int unsigned BUFFER_BEATS = 32;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic [31:0] tag_open_q;
  logic [ 1:0] mbp_busy_q;
  logic [ 1:0] mci_busy_q;
  logic        in_picture_q;
  logic        in_slice_q;
  logic        pic_end_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_open_q     <= '0;
      mbp_busy_q     <= '0;
      mci_busy_q     <= '0;
      in_picture_q   <= 1'b0;
      in_slice_q     <= 1'b0;
      pic_end_seen_q <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) tag_open_q[rd_req_tag] <= 1'b1;
      if (rd_rsp_valid && rd_rsp_last) tag_open_q[rd_rsp_tag] <= 1'b0;

      if (mbp_release) mbp_busy_q[mbp_release_bank] <= 1'b0;
      if (mci_release) mci_busy_q[mci_release_bank] <= 1'b0;
      if (hdr_valid) begin
        mbp_busy_q[hdr_bank] <= 1'b1;
        mci_busy_q[hdr_bank] <= 1'b1;
      end

      if (bits_start) in_slice_q <= 1'b1;
      if (bits_done) in_slice_q <= 1'b0;
      if (bits_pic_end) pic_end_seen_q <= 1'b1;

      if (pic_start) begin
        in_picture_q   <= 1'b1;
        pic_end_seen_q <= 1'b0;
        mbp_busy_q     <= '0;
        mci_busy_q     <= '0;
      end
      if (fe_done) in_picture_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_len
  ) && $stable(
      rd_req_tag
  ));

  a_rd_burst_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_len == 4'd0) || (rd_req_len == 4'd1) || (rd_req_len == 4'd3) ||
      (rd_req_len == 4'd7) || (rd_req_len == 4'd15));

  a_rd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> ((rd_req_addr[11:0] & 12'({rd_req_len, 4'hf})) == '0) &&
      (rd_req_addr[3:0] == 4'h0));

  a_rd_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && rd_req_ready |-> !tag_open_q[rd_req_tag]);

  a_rsp_tag_open :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> tag_open_q[rd_rsp_tag]);

  a_buffer_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_write |-> !buffer_write_filled);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(buffer_used) <= BUFFER_BEATS);

  a_byte_take :
  assert property (@(posedge clk) disable iff (!rst_n) byte_take |-> byte_valid);

  // ==========================================================================
  // Bit window
  // ==========================================================================
  a_advance_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_advance |-> bits_valid && (in_slice_q || bits_start));

  a_window_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_valid && !bits_advance && !bits_done |=> bits_valid && $stable(
      bits_window
  ));

  a_avail_range :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid |-> bits_avail <= 7'd64);

  a_window_fill :
  assert property (@(posedge clk) disable iff (!rst_n) window_fill <= 8'd128);

  a_reader_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(hdr_rd_req && pwt_rd_req));

  // ==========================================================================
  // Slice table and sequencing
  // ==========================================================================
  a_tab_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_valid |-> !mbp_busy_q[tab_bank] && !mci_busy_q[tab_bank]);

  a_hdr_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid |-> !mbp_busy_q[hdr_bank] && !mci_busy_q[hdr_bank]);

  a_tab_before_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) !(tab_valid && hdr_valid));

  a_start_follows_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |=> bits_start);

  a_start_after_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) bits_start |-> $past(hdr_valid));

  a_release_busy_mbp :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbp_release |-> mbp_busy_q[mbp_release_bank]);

  a_release_busy_mci :
  assert property (@(posedge clk) disable iff (!rst_n)
      mci_release |-> mci_busy_q[mci_release_bank]);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pic_start |-> !in_picture_q);

  a_slice_in_picture :
  assert property (@(posedge clk) disable iff (!rst_n) bits_start |-> in_picture_q && !in_slice_q);

  a_pic_end_outside_slice :
  assert property (@(posedge clk) disable iff (!rst_n) bits_pic_end |-> !in_slice_q && in_picture_q);

  a_fe_done_after_pic_end :
  assert property (@(posedge clk) disable iff (!rst_n) fe_done |-> pic_end_seen_q);

endmodule
