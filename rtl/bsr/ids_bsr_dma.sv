// ============================================================================
// ids_bsr_dma.sv : byte stream reads into a reserved beat buffer
// ============================================================================

module ids_bsr_dma
  import ids_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic            [    ADDR_W-1:0] stream_addr,
    input  logic            [          31:0] stream_len,
           ids_rd_if.client                  rd,
    input  logic                             tab_req,
    input  logic            [    ADDR_W-1:4] tab_addr,
    output logic                             tab_ack,
    output logic            [AXI_DATA_W-1:0] tab_data,
    output logic                             out_valid,
    input  logic                             out_ready,
    output logic            [           7:0] out_data,
    output logic                             out_end
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned BEAT_W = 29;
  localparam int unsigned NUM_TAGS = 4;
  localparam int unsigned TAG_IDX_W = 2;
  localparam logic [4:0] TAB_TAG = 5'd4;

  // ==========================================================================
  // Request side
  // ==========================================================================
  logic [   ADDR_W-1:0]            next_addr_q;
  logic [   BEAT_W-1:0]            beats_left_q;
  logic                            req_valid_q;
  logic [   ADDR_W-1:0]            req_addr_q;
  logic [          3:0]            req_len_q;
  logic [          4:0]            req_tag_q;
  logic                            tab_pending_q;
  logic [   ADDR_W-1:0]            tab_addr_q;
  logic [      PTR_W:0]            alloc_ptr_q;
  logic [      PTR_W:0]            rd_ptr_q;
  logic [ NUM_TAGS-1:0]            tag_busy_q;
  logic [ NUM_TAGS-1:0][PTR_W-1:0] tag_base_q;
  logic [ NUM_TAGS-1:0][      3:0] tag_count_q;
  logic [TAG_IDX_W-1:0]            next_tag_q;
  logic [          4:0]            burst_beats;
  logic [          4:0]            align_beats;
  logic [          4:0]            size_beats;
  logic [      PTR_W:0]            used;
  logic                            space_ok;
  logic                            issue_stream;
  logic                            issue_tab;

  // Natural alignment of the next beat address
  always_comb begin
    if (next_addr_q[4]) align_beats = 5'd1;
    else if (next_addr_q[5]) align_beats = 5'd2;
    else if (next_addr_q[6]) align_beats = 5'd4;
    else if (next_addr_q[7]) align_beats = 5'd8;
    else align_beats = 5'd16;
  end

  always_comb begin
    if (beats_left_q >= BEAT_W'(16)) size_beats = 5'd16;
    else if (beats_left_q >= BEAT_W'(8)) size_beats = 5'd8;
    else if (beats_left_q >= BEAT_W'(4)) size_beats = 5'd4;
    else if (beats_left_q >= BEAT_W'(2)) size_beats = 5'd2;
    else size_beats = 5'd1;
  end

  assign burst_beats = (align_beats < size_beats) ? align_beats : size_beats;
  assign used = alloc_ptr_q - rd_ptr_q;
  assign space_ok = (32'(used) + 32'(burst_beats)) <= 32'(DEPTH);
  assign issue_tab = !req_valid_q && tab_pending_q;
  assign issue_stream = !req_valid_q && !tab_pending_q && (beats_left_q != '0) &&
      !tag_busy_q[next_tag_q] && space_ok;

  assign rd.req_valid = req_valid_q;
  assign rd.req_addr = req_addr_q;
  assign rd.req_len = req_len_q;
  assign rd.req_tag = req_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_addr_q   <= '0;
      beats_left_q  <= '0;
      req_valid_q   <= 1'b0;
      req_addr_q    <= '0;
      req_len_q     <= '0;
      req_tag_q     <= '0;
      tab_pending_q <= 1'b0;
      tab_addr_q    <= '0;
      alloc_ptr_q   <= '0;
      next_tag_q    <= '0;
      tag_base_q    <= '0;
    end else begin
      if (tab_req) begin
        tab_pending_q <= 1'b1;
        tab_addr_q    <= {tab_addr, 4'h0};
      end

      if (start) begin
        next_addr_q <= {stream_addr[ADDR_W-1:4], 4'h0};
        beats_left_q <= (stream_len == '0) ? '0 :
            BEAT_W'((33'(stream_len) + 33'(stream_addr[3:0]) + 33'd15) >> 4);
        alloc_ptr_q <= '0;
        next_tag_q <= '0;
      end else if (rd.req_valid && rd.req_ready) begin
        req_valid_q <= 1'b0;
      end else if (issue_tab) begin
        req_valid_q   <= 1'b1;
        req_addr_q    <= tab_addr_q;
        req_len_q     <= '0;
        req_tag_q     <= TAB_TAG;
        tab_pending_q <= 1'b0;
      end else if (issue_stream) begin
        req_valid_q            <= 1'b1;
        req_addr_q             <= next_addr_q;
        req_len_q              <= 4'(burst_beats - 5'd1);
        req_tag_q              <= 5'(next_tag_q);
        tag_base_q[next_tag_q] <= alloc_ptr_q[PTR_W-1:0];
        next_tag_q             <= next_tag_q + 1'b1;
        alloc_ptr_q            <= alloc_ptr_q + (PTR_W + 1)'(burst_beats);
        next_addr_q            <= next_addr_q + ADDR_W'({burst_beats, 4'h0});
        beats_left_q           <= beats_left_q - BEAT_W'(burst_beats);
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  logic [     DEPTH-1:0] filled_q;
  logic                  ram_wr;
  logic [     PTR_W-1:0] ram_wr_addr;
  logic [ TAG_IDX_W-1:0] rsp_index;
  logic                  rsp_stream;
  logic                  ram_rd;
  logic [AXI_DATA_W-1:0] ram_rd_data;

  assign rsp_index   = rd.rsp_tag[TAG_IDX_W-1:0];
  assign rsp_stream  = rd.rsp_valid && (rd.rsp_tag != TAB_TAG);
  assign ram_wr      = rsp_stream;
  assign ram_wr_addr = tag_base_q[rsp_index] + PTR_W'(tag_count_q[rsp_index]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy_q  <= '0;
      tag_count_q <= '0;
      tab_ack     <= 1'b0;
      tab_data    <= '0;
    end else begin
      tab_ack <= rd.rsp_valid && (rd.rsp_tag == TAB_TAG);
      if (rd.rsp_valid && (rd.rsp_tag == TAB_TAG)) tab_data <= rd.rsp_data;

      if (rsp_stream) begin
        tag_count_q[rsp_index] <= rd.rsp_last ? 4'd0 : tag_count_q[rsp_index] + 4'd1;
        if (rd.rsp_last) tag_busy_q[rsp_index] <= 1'b0;
      end
      if (!start && issue_stream) tag_busy_q[next_tag_q] <= 1'b1;
    end
  end

  ids_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (ram_wr),
      .wr_addr(ram_wr_addr),
      .wr_data(rd.rsp_data),
      .rd_en  (ram_rd),
      .rd_addr(rd_ptr_q[PTR_W-1:0]),
      .rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Byte output
  // ==========================================================================
  logic                  rd_pend_q;
  logic                  next_valid_q;
  logic [AXI_DATA_W-1:0] cur_data_q;
  logic                  cur_valid_q;
  logic [           3:0] cur_index_q;
  logic                  first_beat_q;
  logic [           3:0] first_offset_q;
  logic [          31:0] bytes_left_q;
  logic                  started_q;
  logic                  take_byte;
  logic                  cur_empties;
  logic                  load_cur;

  assign ram_rd      = filled_q[rd_ptr_q[PTR_W-1:0]] && !rd_pend_q && !next_valid_q;
  assign take_byte   = out_valid && out_ready;
  assign cur_empties = take_byte && ((cur_index_q == 4'hf) || (bytes_left_q == 32'd1));
  assign load_cur    = next_valid_q && (!cur_valid_q || cur_empties);

  assign out_valid   = cur_valid_q;
  assign out_data    = cur_data_q[8*cur_index_q+:8];
  assign out_end     = started_q && (bytes_left_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q       <= '0;
      rd_ptr_q       <= '0;
      rd_pend_q      <= 1'b0;
      next_valid_q   <= 1'b0;
      cur_data_q     <= '0;
      cur_valid_q    <= 1'b0;
      cur_index_q    <= '0;
      first_beat_q   <= 1'b0;
      first_offset_q <= '0;
      bytes_left_q   <= '0;
      started_q      <= 1'b0;
    end else if (start) begin
      filled_q       <= '0;
      rd_ptr_q       <= '0;
      rd_pend_q      <= 1'b0;
      next_valid_q   <= 1'b0;
      cur_valid_q    <= 1'b0;
      first_beat_q   <= 1'b1;
      first_offset_q <= stream_addr[3:0];
      bytes_left_q   <= stream_len;
      started_q      <= 1'b1;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (ram_rd && (rd_ptr_q[PTR_W-1:0] == PTR_W'(i))) filled_q[i] <= 1'b0;
        if (ram_wr && (ram_wr_addr == PTR_W'(i))) filled_q[i] <= 1'b1;
      end
      if (ram_rd) rd_ptr_q <= rd_ptr_q + 1'b1;
      rd_pend_q <= ram_rd;

      if (rd_pend_q) next_valid_q <= 1'b1;
      else if (load_cur) next_valid_q <= 1'b0;

      if (take_byte) begin
        bytes_left_q <= bytes_left_q - 32'd1;
        cur_index_q  <= cur_index_q + 4'd1;
      end
      if (load_cur) begin
        cur_data_q   <= ram_rd_data;
        cur_valid_q  <= 1'b1;
        cur_index_q  <= first_beat_q ? first_offset_q : 4'd0;
        first_beat_q <= 1'b0;
      end else if (cur_empties) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

endmodule
