// ============================================================================
// ids_axi_wb.sv : frame write-back, row segments into 64-byte bursts
// ============================================================================

module ids_axi_wb
  import ids_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            pic_start,
    input  pic_params_t                     params,
    input  desc_t                           desc,
    input  dpb_slot_t       [NUM_SLOTS-1:0] dpb,
           ids_pix_if.dst                   pix,
           ids_wr_if.client                 wr,
    output logic                            wb_done
);

  // ==========================================================================
  // Buffer layout
  // ==========================================================================
  // One 64-byte slot per picture row in flight, luma rows by y mod 64 and
  // chroma rows by y mod 32. A slot collects the four segments of one group
  // of four MB columns.
  localparam int unsigned SLOT_BITS = 7;
  localparam int unsigned LUMA_SLOTS = 64;
  localparam int unsigned SLOTS = LUMA_SLOTS + 32;
  localparam int unsigned RAM_DEPTH = SLOTS * 4;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned GROUP_W = MB_X_W - 2;
  localparam int unsigned Y_W = 12;
  localparam int unsigned JOB_W = SLOT_BITS + 1 + Y_W + GROUP_W + 1;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned BEATS = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int unsigned PENDING_W = 6;

  // ==========================================================================
  // Picture geometry
  // ==========================================================================
  // Registered from the picture context, which is stable from one cycle
  // before start, well ahead of the first segment.
  logic [MB_X_W:0]    width_mbs;
  logic [PITCH_W-1:0] pitch;
  logic [ADDR_W-1:0]  luma_base;
  logic [ADDR_W-1:0]  chroma_base;

  always_ff @(posedge clk) begin
    width_mbs   <= params.width_mbs;
    pitch       <= params.pitch;
    luma_base   <= '0;
    chroma_base <= '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (desc.cur_slot == SLOT_W'(s)) begin
        luma_base   <= dpb[s].luma_base;
        chroma_base <= dpb[s].chroma_base;
      end
    end
  end

  // ==========================================================================
  // Segment input
  // ==========================================================================
  logic                        running;
  logic [(1 << SLOT_BITS)-1:0] pending;
  logic [       SLOT_BITS-1:0] in_slot;
  logic                        in_complete;
  logic                        accept;
  logic                        job_room;
  logic                        job_valid;
  logic                        job_pop;
  logic [           JOB_W-1:0] job;
  logic [          MB_X_W-1:0] last_col;
  logic [                 2:0] job_count;
  logic                        out_room;

  assign last_col = MB_X_W'(width_mbs - 1'b1);
  assign in_slot     = (pix.plane == PLANE_CHROMA) ? SLOT_BITS'(LUMA_SLOTS + 32'(pix.y[4:0])) :
                                                     SLOT_BITS'(pix.y[5:0]);
  assign in_complete = (pix.mb_x[1:0] == 2'd3) || (pix.mb_x == last_col);
  assign pix.ready = running && !pending[in_slot] && (!in_complete || job_room);
  assign accept = pix.valid && pix.ready;

  ids_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept && in_complete),
      .in_ready (job_room),
      .in_data  ({in_slot, pix.plane == PLANE_CHROMA, pix.y, pix.mb_x[MB_X_W-1:2], pix.last}),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    (job_count)
  );

  // ==========================================================================
  // Row buffer
  // ==========================================================================
  logic                  rd_en;
  logic [RAM_ADDR_W-1:0] rd_addr;
  logic [AXI_DATA_W-1:0] rd_data;

  ids_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_rows (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr({in_slot, pix.mb_x[1:0]}),
      .wr_data(pix.data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ==========================================================================
  // Burst pipeline: job, address product, send
  // ==========================================================================
  logic                   s1_valid;
  logic [  SLOT_BITS-1:0] s1_slot;
  logic                   s1_chroma;
  logic [        Y_W-1:0] s1_y;
  logic [    GROUP_W-1:0] s1_group;
  logic                   s1_last;

  logic                   s2_valid;
  logic [  SLOT_BITS-1:0] s2_slot;
  logic [    GROUP_W-1:0] s2_group;
  logic                   s2_last;
  logic [     ADDR_W-1:0] s2_base;
  logic [Y_W+PITCH_W-1:0] s2_row;

  logic                   s3_valid;
  logic [  SLOT_BITS-1:0] s3_slot;
  logic [    GROUP_W-1:0] s3_group;
  logic                   s3_last;
  logic [     ADDR_W-1:0] s3_addr;
  logic                   s3_req_done;
  logic [            2:0] s3_reads;

  logic                   s3_finish;
  logic                   s2_move;
  logic                   s1_move;
  logic                   req_fire;
  logic                   read_last;

  assign req_fire = wr.req_valid && wr.req_ready;
  assign read_last = rd_en && (s3_reads == 3'(BEATS - 1));
  assign s3_finish = s3_valid && (s3_req_done || req_fire) &&
      ((s3_reads == 3'(BEATS)) || read_last);
  assign s2_move = s2_valid && (!s3_valid || s3_finish);
  assign s1_move = s1_valid && (!s2_valid || s2_move);
  assign job_pop = job_valid && (!s1_valid || s1_move);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      if (job_pop) s1_valid <= 1'b1;
      else if (s1_move) s1_valid <= 1'b0;
      if (s1_move) s2_valid <= 1'b1;
      else if (s2_move) s2_valid <= 1'b0;
      if (s2_move) s3_valid <= 1'b1;
      else if (s3_finish) s3_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) {s1_slot, s1_chroma, s1_y, s1_group, s1_last} <= job;
    if (s1_move) begin
      s2_slot  <= s1_slot;
      s2_group <= s1_group;
      s2_last  <= s1_last;
      s2_base  <= s1_chroma ? chroma_base : luma_base;
      s2_row   <= s1_y * pitch;
    end
    if (s2_move) begin
      s3_slot  <= s2_slot;
      s3_group <= s2_group;
      s3_last  <= s2_last;
      s3_addr  <= s2_base + ADDR_W'(s2_row) + ADDR_W'({s2_group, 6'b0});
    end
  end

  // Request and buffer reads of the send stage
  logic                           out_valid;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                           read_wait;
  logic [                    1:0] read_beat;
  logic                           read_strb;

  assign rd_en   = s3_valid && (s3_reads != 3'(BEATS)) &&
      ((32'(out_count) + 32'(read_wait)) < OUT_DEPTH);
  assign rd_addr = {s3_slot, s3_reads[1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_req_done <= 1'b0;
      s3_reads    <= '0;
      read_wait   <= 1'b0;
      read_beat   <= '0;
      read_strb   <= 1'b0;
    end else begin
      if (s2_move) begin
        s3_req_done <= 1'b0;
        s3_reads    <= '0;
      end else begin
        if (req_fire) s3_req_done <= 1'b1;
        if (rd_en) s3_reads <= s3_reads + 1'b1;
      end
      read_wait <= rd_en;
      read_beat <= s3_reads[1:0];
      read_strb <= ({1'b0, s3_group, s3_reads[1:0]} <= {1'b0, last_col});
    end
  end

  assign wr.req_valid = s3_valid && !s3_req_done;
  assign wr.req_addr  = s3_addr;
  assign wr.req_len   = 4'(BEATS - 1);
  assign wr.req_tag   = '0;

  // Beats go out only behind their accepted request.
  logic [2:0] req_credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_credit <= '0;
    end else begin
      req_credit <= req_credit + 3'(req_fire) - 3'(wr.dat_valid && wr.dat_ready && wr.dat_last);
    end
  end

  ids_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_wait),
      .in_ready (out_room),
      .in_data  ({rd_data, {AXI_STRB_W{read_strb}}, read_beat == 2'(BEATS - 1)}),
      .out_valid(out_valid),
      .out_ready(wr.dat_ready && (req_credit != '0)),
      .out_data ({wr.dat_data, wr.dat_strb, wr.dat_last}),
      .count    (out_count)
  );

  assign wr.dat_valid = out_valid && (req_credit != '0);

  // Slots free once their four reads are out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      pending <= '0;
    end else begin
      running <= 1'b1;
      for (int s = 0; s < (1 << SLOT_BITS); s++) begin
        if (accept && in_complete && (in_slot == SLOT_BITS'(s))) pending[s] <= 1'b1;
        else if (s3_finish && (s3_slot == SLOT_BITS'(s))) pending[s] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  // wb_done follows the last segment once every burst of the picture has
  // left the buffer and every write has its response.
  logic [PENDING_W-1:0] outstanding;
  logic                 last_sent;
  logic                 done_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      last_sent   <= 1'b0;
      done_sent   <= 1'b0;
      wb_done     <= 1'b0;
    end else begin
      outstanding <= outstanding + PENDING_W'(req_fire) - PENDING_W'(wr.rsp_valid);
      wb_done     <= 1'b0;
      if (pic_start) begin
        last_sent <= 1'b0;
        done_sent <= 1'b0;
      end else begin
        if (s3_finish && s3_last) last_sent <= 1'b1;
        if (last_sent && !done_sent && (outstanding == '0) && !out_valid && !read_wait) begin
          done_sent <= 1'b1;
          wb_done   <= 1'b1;
        end
      end
    end
  end

  logic unused;
  assign unused = ^{job_count, out_room, wr.rsp_err, wr.rsp_tag, params, desc};

endmodule
