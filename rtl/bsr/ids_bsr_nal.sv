// ============================================================================
// ids_bsr_nal.sv : start code scan and emulation prevention removal
// ============================================================================

module ids_bsr_nal
  import ids_pkg::*;
  import ids_bsr_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  logic        in_valid,
    output logic        in_ready,
    input  logic  [7:0] in_data,
    input  logic        in_end,
    output logic        out_valid,
    input  logic        out_ready,
    output item_t       out_item
);

  // Zero payload bytes are held back as a count, and the latest non-zero byte
  // is held too. Both are released only when a later non-zero byte arrives, so
  // the byte that carries the stop bit is known when it leaves, and trailing
  // zero bytes and cabac_zero_words are dropped at the end of the NAL unit.
  // A NAL unit ends at three zero bytes as well as at a start code prefix
  // (Annex B.2), and bytes from there up to the next prefix are dropped.

  logic  [ 1:0] zero_run_q;
  logic         in_nal_q;
  logic         expect_hdr_q;
  logic         hold_valid_q;
  logic  [ 7:0] hold_data_q;
  logic  [31:0] pend_zeros_q;
  logic         eos_sent_q;

  logic         push;
  item_t        push_item;
  logic         push_ready;
  logic         consume;
  logic         is_start_code;
  logic         is_escape;
  logic         is_unit_end;
  logic         fifo_rst_n;
  // Occupancy is not needed, the ready output covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ 1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [ 1:0] zero_run_next;

  assign is_start_code = (in_data == 8'h01) && (zero_run_q >= 2'd2);
  assign is_escape = in_nal_q && !expect_hdr_q && (in_data == 8'h03) && (zero_run_q >= 2'd2);
  assign is_unit_end = in_nal_q && !expect_hdr_q && (in_data == 8'h00) && (zero_run_q >= 2'd2);
  assign zero_run_next = (in_data != 8'h00) ? 2'd0 : (zero_run_q == 2'd3) ? 2'd3 : zero_run_q + 2'd1;

  // ==========================================================================
  // Byte classification
  // ==========================================================================
  always_comb begin
    push      = 1'b0;
    push_item = '{kind: ITEM_BYTE, data: 8'h00, last: 1'b0};
    consume   = 1'b0;

    if (eos_sent_q) begin
      consume = 1'b0;
    end else if (in_valid) begin
      if (is_start_code || is_unit_end) begin
        if (in_nal_q && hold_valid_q) begin
          push      = 1'b1;
          push_item = '{kind: ITEM_BYTE, data: hold_data_q, last: 1'b1};
        end else begin
          consume = 1'b1;
        end
      end else if (!in_nal_q || is_escape || (!expect_hdr_q && (in_data == 8'h00))) begin
        consume = 1'b1;
      end else if (expect_hdr_q) begin
        push      = 1'b1;
        push_item = '{kind: ITEM_HDR, data: in_data, last: 1'b0};
        consume   = push_ready;
      end else if (hold_valid_q) begin
        push      = 1'b1;
        push_item = '{kind: ITEM_BYTE, data: hold_data_q, last: 1'b0};
      end else if (pend_zeros_q != '0) begin
        push      = 1'b1;
        push_item = '{kind: ITEM_BYTE, data: 8'h00, last: 1'b0};
      end else begin
        consume = 1'b1;
      end
    end else if (in_end) begin
      push = 1'b1;
      if (in_nal_q && hold_valid_q)
        push_item = '{kind: ITEM_BYTE, data: hold_data_q, last: 1'b1};
      else push_item = '{kind: ITEM_EOS, data: 8'h00, last: 1'b0};
    end
  end

  assign in_ready = consume;

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      zero_run_q   <= '0;
      in_nal_q     <= 1'b0;
      expect_hdr_q <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_data_q  <= '0;
      pend_zeros_q <= '0;
      eos_sent_q   <= 1'b0;
    end else begin
      if (push && push_ready) begin
        if (push_item.kind == ITEM_EOS) eos_sent_q <= 1'b1;
        else if (push_item.kind == ITEM_BYTE && hold_valid_q) hold_valid_q <= 1'b0;
        else if (push_item.kind == ITEM_BYTE) pend_zeros_q <= pend_zeros_q - 32'd1;
      end

      if (consume) begin
        zero_run_q <= is_escape ? 2'd0 : zero_run_next;
        if (is_start_code) begin
          in_nal_q     <= 1'b1;
          expect_hdr_q <= 1'b1;
          pend_zeros_q <= '0;
        end else if (is_unit_end) begin
          in_nal_q     <= 1'b0;
          pend_zeros_q <= '0;
        end else if (in_nal_q && expect_hdr_q) begin
          expect_hdr_q <= 1'b0;
        end else if (in_nal_q && !is_escape && (in_data == 8'h00)) begin
          pend_zeros_q <= pend_zeros_q + 32'd1;
        end else if (in_nal_q && !is_escape) begin
          hold_valid_q <= 1'b1;
          hold_data_q  <= in_data;
        end
      end
    end
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  assign fifo_rst_n = rst_n && !start;

  ids_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_item),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_item),
      .count    (fifo_count)
  );

endmodule
