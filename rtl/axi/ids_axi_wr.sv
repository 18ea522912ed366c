// ============================================================================
// ids_axi_wr.sv : write arbitration, AW and W sequencing, B routing
// ============================================================================

module ids_axi_wr
  import ids_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic core_rst_n,
    input  logic quiesce,
    output logic idle,
    output logic err_event,

    ids_wr_if.server cmd_wr,
    ids_wr_if.server col_wr,
    ids_wr_if.server wb_wr,
    ids_wr_if.server spl_wr,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready
);

  // ==========================================================================
  // Sources
  // ==========================================================================
  localparam int unsigned SOURCES = 4;
  localparam int unsigned SRC_CMD = 0;
  localparam int unsigned SRC_COL = 1;
  localparam int unsigned SRC_WB = 2;
  localparam int unsigned SRC_SPL = 3;
  localparam int unsigned SRC_W = 2;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned REQ_W = ADDR_W + 4 + TAG_W;
  localparam int unsigned BEAT_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned DATA_DEPTH = 16;
  localparam int unsigned AVAIL_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned WB_MAX = 16;
  localparam int unsigned WB_CNT_W = $clog2(WB_MAX + 1);
  localparam int unsigned AW_W = AXI_ID_W + ADDR_W + 4 + SRC_W;
  localparam int unsigned WQ_W = 4 + SRC_W;
  localparam int unsigned WQ_DEPTH = 4;

  logic [SOURCES-1:0]             req_valid;
  logic [SOURCES-1:0]             req_ready;
  logic [SOURCES-1:0][ REQ_W-1:0] req_in;
  logic [SOURCES-1:0]             dat_valid;
  logic [SOURCES-1:0]             dat_ready;
  logic [SOURCES-1:0][BEAT_W-1:0] dat_in;

  assign req_valid = {spl_wr.req_valid, wb_wr.req_valid, col_wr.req_valid, cmd_wr.req_valid};
  assign req_in[SRC_CMD] = {cmd_wr.req_addr, cmd_wr.req_len, cmd_wr.req_tag};
  assign req_in[SRC_COL] = {col_wr.req_addr, col_wr.req_len, col_wr.req_tag};
  assign req_in[SRC_WB] = {wb_wr.req_addr, wb_wr.req_len, wb_wr.req_tag};
  assign req_in[SRC_SPL] = {spl_wr.req_addr, spl_wr.req_len, spl_wr.req_tag};
  // No source port accepts a transfer while the buffers are in reset.
  logic running;

  always_ff @(posedge clk) begin
    if (!core_rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  logic [SOURCES-1:0] req_room;
  logic [SOURCES-1:0] dat_room;

  assign req_ready = req_room & {SOURCES{running}};
  assign dat_ready = dat_room & {SOURCES{running}};

  assign cmd_wr.req_ready = req_ready[SRC_CMD];
  assign col_wr.req_ready = req_ready[SRC_COL];
  assign wb_wr.req_ready = req_ready[SRC_WB];
  assign spl_wr.req_ready = req_ready[SRC_SPL];

  assign dat_valid = {spl_wr.dat_valid, wb_wr.dat_valid, col_wr.dat_valid, cmd_wr.dat_valid};
  assign dat_in[SRC_CMD] = {cmd_wr.dat_data, cmd_wr.dat_strb};
  assign dat_in[SRC_COL] = {col_wr.dat_data, col_wr.dat_strb};
  assign dat_in[SRC_WB] = {wb_wr.dat_data, wb_wr.dat_strb};
  assign dat_in[SRC_SPL] = {spl_wr.dat_data, spl_wr.dat_strb};
  assign cmd_wr.dat_ready = dat_ready[SRC_CMD];
  assign col_wr.dat_ready = dat_ready[SRC_COL];
  assign wb_wr.dat_ready = dat_ready[SRC_WB];
  assign spl_wr.dat_ready = dat_ready[SRC_SPL];

  // ==========================================================================
  // Request and data buffers per source
  // ==========================================================================
  logic [SOURCES-1:0]              head_valid;
  logic [SOURCES-1:0][  REQ_W-1:0] head;
  logic [SOURCES-1:0][ ADDR_W-1:0] head_addr;
  logic [SOURCES-1:0][        3:0] head_len;
  logic [SOURCES-1:0][  TAG_W-1:0] head_tag;
  logic [SOURCES-1:0]              beat_valid;
  logic [SOURCES-1:0]              beat_pop;
  logic [SOURCES-1:0][ BEAT_W-1:0] beat;
  logic [SOURCES-1:0][AVAIL_W-1:0] avail;
  logic [SOURCES-1:0]              grant;
  logic [SOURCES-1:0][        1:0] req_count;
  logic [SOURCES-1:0][AVAIL_W-1:0] data_count;
  logic [        1:0]              aw_count;
  logic [        2:0]              wq_count;
  logic [        1:0]              w_count;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    ids_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(2)
    ) u_req (
        .clk      (clk),
        .rst_n    (core_rst_n),
        .in_valid (req_valid[s] && running),
        .in_ready (req_room[s]),
        .in_data  (req_in[s]),
        .out_valid(head_valid[s]),
        .out_ready(grant[s]),
        .out_data (head[s]),
        .count    (req_count[s])
    );

    ids_fifo #(
        .WIDTH(BEAT_W),
        .DEPTH(DATA_DEPTH)
    ) u_data (
        .clk      (clk),
        .rst_n    (core_rst_n),
        .in_valid (dat_valid[s] && running),
        .in_ready (dat_room[s]),
        .in_data  (dat_in[s]),
        .out_valid(beat_valid[s]),
        .out_ready(beat_pop[s]),
        .out_data (beat[s]),
        .count    (data_count[s])
    );

    assign {head_addr[s], head_len[s], head_tag[s]} = head[s];

    // Beats buffered and not yet claimed by a granted burst
    always_ff @(posedge clk) begin
      if (!core_rst_n) begin
        avail[s] <= '0;
      end else begin
        avail[s] <= avail[s] + AVAIL_W'(dat_valid[s] && dat_ready[s]) -
            (grant[s] ? AVAIL_W'(head_len[s]) + 1'b1 : '0);
      end
    end
  end

  // dat_last carries nothing the burst length does not already give.
  logic unused;
  assign unused = ^{cmd_wr.dat_last, col_wr.dat_last, wb_wr.dat_last, spl_wr.dat_last, req_count,
                    data_count,
                    aw_count, wq_count, w_count, m_axi_bresp[0]};

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  logic [     IDS-1:0]               id_busy;
  logic [     IDS-1:0][   TAG_W-1:0] id_tag;
  logic [ SOURCES-1:0][AXI_ID_W-1:0] src_id;
  logic [ SOURCES-1:0]               eligible;
  logic [ SOURCES-1:0]               rr_mask;
  logic [WB_CNT_W-1:0]               wb_count;
  logic [         2:0]               wb_turn;
  logic                              aw_in_ready;
  logic                              granted;

  assign src_id[SRC_CMD] = AXI_ID_CMD_BASE | AXI_ID_W'(head_tag[SRC_CMD][1:0]);
  assign src_id[SRC_COL] = AXI_ID_COL_BASE | AXI_ID_W'(head_tag[SRC_COL][2:0]);
  assign src_id[SRC_WB]  = AXI_ID_WB_BASE;
  assign src_id[SRC_SPL] = AXI_ID_SPILL_BASE | AXI_ID_W'(head_tag[SRC_SPL][2:0]);

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      eligible[s] = head_valid[s] && !quiesce && aw_in_ready &&
          ({1'b0, avail[s]} > (AVAIL_W + 1)'(head_len[s]));
    end
    eligible[SRC_CMD] = eligible[SRC_CMD] && !id_busy[src_id[SRC_CMD]];
    eligible[SRC_COL] = eligible[SRC_COL] && !id_busy[src_id[SRC_COL]];
    eligible[SRC_WB]  = eligible[SRC_WB] && (wb_count != WB_CNT_W'(WB_MAX));
    eligible[SRC_SPL] = eligible[SRC_SPL] && !id_busy[src_id[SRC_SPL]];
  end

  always_comb begin
    logic [SOURCES-1:0] masked;
    logic [SOURCES-1:0] pool;
    masked = eligible & ~rr_mask;
    pool   = (masked != '0) ? masked : eligible;
    grant  = pool & (~pool + 1'b1);
  end

  assign granted = (grant != '0);

  logic [AXI_ID_W-1:0] grant_id;
  logic [   TAG_W-1:0] grant_tag;
  logic [    AW_W-1:0] aw_in;

  always_comb begin
    grant_id  = '0;
    grant_tag = '0;
    aw_in     = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        grant_id  = src_id[s];
        grant_tag = head_tag[s];
        aw_in     = {src_id[s], head_addr[s], head_len[s], SRC_W'(s)};
      end
    end
  end

  // ==========================================================================
  // AW queue and W order queue
  // ==========================================================================
  logic [ AW_W-1:0] aw_out;
  logic             aw_out_valid;
  logic             aw_held;
  logic             aw_fire;
  logic [SRC_W-1:0] aw_src;
  logic [      3:0] aw_len;
  logic             wq_in_ready;
  logic             wq_valid;
  logic [ WQ_W-1:0] wq_head;

  ids_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .in_valid (granted),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(aw_fire),
      .out_data (aw_out),
      .count    (aw_count)
  );

  // An AW is first shown only when the W order queue has room for it, and
  // under quiesce only an AW already shown stays valid.
  assign m_axi_awvalid = aw_out_valid && (aw_held || (!quiesce && wq_in_ready));
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  logic [AXI_ID_W-1:0] aw_id;

  // Write-back IDs are numbered at the port, so the turn survives a soft
  // reset that drops granted bursts not yet shown.
  assign {aw_id, m_axi_awaddr, aw_len, aw_src} = aw_out;
  assign m_axi_awid = (aw_src == SRC_W'(SRC_WB)) ? (AXI_ID_WB_BASE | AXI_ID_W'(wb_turn)) : aw_id;
  assign m_axi_awlen = {4'b0, aw_len};

  logic             w_fire;
  logic             w_push;
  logic [      3:0] w_beat;
  logic [SRC_W-1:0] w_src;
  logic [      3:0] w_len;
  logic             w_last;
  logic             out_ready;

  ids_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (wq_in_ready),
      .in_data  ({aw_len, aw_src}),
      .out_valid(wq_valid),
      .out_ready(w_push && w_last),
      .out_data (wq_head),
      .count    (wq_count)
  );

  // ==========================================================================
  // W sequencing
  // ==========================================================================
  // Beats of the burst at the head of the order queue move from their
  // source buffer into a two-entry output stage, one per cycle.
  logic [BEAT_W-1:0] w_data;

  assign {w_len, w_src} = wq_head;
  assign w_last = (w_beat == w_len);
  logic src_beat_valid;

  always_comb begin
    src_beat_valid = 1'b0;
    w_data         = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (w_src == SRC_W'(s)) begin
        src_beat_valid = beat_valid[s];
        w_data         = beat[s];
      end
    end
  end

  assign w_push = wq_valid && out_ready && src_beat_valid;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) beat_pop[s] = w_push && (w_src == SRC_W'(s));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (w_push) begin
      w_beat <= w_last ? '0 : w_beat + 1'b1;
    end
  end

  ids_fifo #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(2)
  ) u_w_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (out_ready),
      .in_data  ({w_data, w_last}),
      .out_valid(m_axi_wvalid),
      .out_ready(w_fire),
      .out_data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
      .count    (w_count)
  );

  assign w_fire = m_axi_wvalid && m_axi_wready;

  // ==========================================================================
  // B input register and routing
  // ==========================================================================
  logic                b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic                b_err;
  logic                b_wb;
  logic                b_cmd;
  logic                b_col;
  logic                b_spl;

  // Responses always have a place, so ready only follows the reset.
  assign m_axi_bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_id    <= '0;
      b_err   <= 1'b0;
      aw_held <= 1'b0;
      wb_turn <= '0;
    end else begin
      if (aw_fire && (aw_src == SRC_W'(SRC_WB))) wb_turn <= wb_turn + 1'b1;
      b_valid <= m_axi_bvalid && m_axi_bready;
      b_id    <= m_axi_bid;
      b_err   <= m_axi_bresp[1];
      aw_held <= m_axi_awvalid && !m_axi_awready;
    end
  end

  assign b_wb  = b_valid && (b_id[5:3] == 3'b001);
  assign b_col = b_valid && (b_id[5:3] == 3'b010);
  assign b_spl = b_valid && (b_id[5:3] == 3'b011);
  assign b_cmd = b_valid && (b_id[5:3] == 3'b000);

  assign cmd_wr.rsp_valid = b_cmd;
  assign col_wr.rsp_valid = b_col;
  assign wb_wr.rsp_valid  = b_wb;
  assign spl_wr.rsp_valid = b_spl;
  assign cmd_wr.rsp_err   = b_err;
  assign col_wr.rsp_err   = b_err;
  assign wb_wr.rsp_err    = b_err;
  assign spl_wr.rsp_err   = b_err;
  assign cmd_wr.rsp_tag   = id_tag[b_id];
  assign col_wr.rsp_tag   = id_tag[b_id];
  assign wb_wr.rsp_tag    = '0;
  assign spl_wr.rsp_tag   = id_tag[b_id];

  assign err_event = b_valid && b_err && !b_cmd;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      id_busy  <= '0;
      rr_mask  <= '0;
      wb_count <= '0;
    end else begin
      if (granted) rr_mask <= grant | (grant - 1'b1);
      wb_count <= wb_count + WB_CNT_W'(grant[SRC_WB]) - WB_CNT_W'(b_wb);
      for (int i = 0; i < IDS; i++) begin
        if (granted && !grant[SRC_WB] && (grant_id == AXI_ID_W'(i))) id_busy[i] <= 1'b1;
        else if (b_valid && (b_id == AXI_ID_W'(i))) id_busy[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (granted) id_tag[grant_id] <= grant_tag;
  end

  // ==========================================================================
  // Idle
  // ==========================================================================
  logic [5:0] issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued <= issued + 6'(aw_fire) - 6'(b_valid);
    end
  end

  assign idle = (issued == '0) && !m_axi_awvalid && !wq_valid && !m_axi_wvalid && !b_valid;

endmodule
