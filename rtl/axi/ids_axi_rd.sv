// ============================================================================
// ids_axi_rd.sv : read arbitration, ID allocation and response routing
// ============================================================================

module ids_axi_rd
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_rst_n,
    input  logic quiesce,
    output logic idle,
    output logic err_event,

    ids_rd_if.server cmd_rd,
    ids_rd_if.server bsr_rd,
    ids_rd_if.server col_rd,
    ids_rd_if.server ref_rd,
    ids_rd_if.server spl_rd,

    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  // ==========================================================================
  // Clients and classes
  // ==========================================================================
  localparam int unsigned CLIENTS = 5;
  localparam int unsigned CLASSES = 3;
  localparam int unsigned CL_CMD = 0;
  localparam int unsigned CL_BSR = 1;
  localparam int unsigned CL_COL = 2;
  localparam int unsigned CL_REF = 3;
  localparam int unsigned CL_SPL = 4;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned MAX_OUT = max_reads(SMALL);
  localparam int unsigned CNT_W = $clog2(MAX_OUT + 1);
  localparam int unsigned TAG_W = 5;
  localparam int unsigned AR_W = AXI_ID_W + ADDR_W + 4;
  localparam logic [TAG_W-1:0] BSR_TABLE_TAG = 5'd4;  // ids_bsr_dma POC cycle-table read

  function automatic int unsigned class_of(input int unsigned client);
    return (client == CL_REF) ? 2 : ((client == CL_COL) || (client == CL_SPL)) ? 1 : 0;
  endfunction

  logic [CLIENTS-1:0]               req_valid;
  logic [CLIENTS-1:0][  ADDR_W-1:0] req_addr;
  logic [CLIENTS-1:0][         3:0] req_len;
  logic [CLIENTS-1:0][   TAG_W-1:0] req_tag;
  logic [CLIENTS-1:0][AXI_ID_W-1:0] req_id;
  logic [CLIENTS-1:0]               grant;

  assign req_valid = {
    spl_rd.req_valid, ref_rd.req_valid, col_rd.req_valid, bsr_rd.req_valid, cmd_rd.req_valid
  };
  assign req_addr = {
    spl_rd.req_addr, ref_rd.req_addr, col_rd.req_addr, bsr_rd.req_addr, cmd_rd.req_addr
  };
  assign req_len = {spl_rd.req_len, ref_rd.req_len, col_rd.req_len, bsr_rd.req_len, cmd_rd.req_len};
  assign req_tag = {spl_rd.req_tag, ref_rd.req_tag, col_rd.req_tag, bsr_rd.req_tag, cmd_rd.req_tag};

  // One ID per tag inside each client's range. The POC cycle-table read of
  // ids_bsr is a parameter read, so it takes set-up ID 0x00.
  assign req_id[CL_CMD] = AXI_ID_CMD_BASE | AXI_ID_W'(cmd_rd.req_tag[1:0]);
  assign req_id[CL_BSR] = (bsr_rd.req_tag == BSR_TABLE_TAG) ? AXI_ID_CMD_BASE :
      AXI_ID_CMD_BASE | AXI_ID_W'(3'b100 | {1'b0, bsr_rd.req_tag[1:0]});
  assign req_id[CL_COL] = AXI_ID_COL_BASE | AXI_ID_W'(col_rd.req_tag[2:0]);
  assign req_id[CL_REF] = AXI_ID_REF_BASE | AXI_ID_W'(ref_rd.req_tag);
  assign req_id[CL_SPL] = AXI_ID_SPILL_BASE | AXI_ID_W'(spl_rd.req_tag[2:0]);

  assign cmd_rd.req_ready = grant[CL_CMD];
  assign bsr_rd.req_ready = grant[CL_BSR];
  assign col_rd.req_ready = grant[CL_COL];
  assign ref_rd.req_ready = grant[CL_REF];
  assign spl_rd.req_ready = grant[CL_SPL];

  // ==========================================================================
  // Reservation state
  // ==========================================================================
  // Counts include requests granted but still in the AR queue, so a slot is
  // held from the grant until the last beat of the response.
  logic [    IDS-1:0]            id_busy;
  logic [    IDS-1:0][TAG_W-1:0] id_tag;
  logic [    IDS-1:0]            id_err;
  logic [  CNT_W-1:0]            total;
  logic [CLASSES-1:0][CNT_W-1:0] class_count;
  logic [CLASSES-1:0]            class_pending;
  logic [CLIENTS-1:0]            eligible;
  logic                          ar_in_ready;
  logic [CLIENTS-1:0]            rr_mask;
  logic                          running;

  always_comb begin
    class_pending = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (req_valid[c]) class_pending[class_of(c)] = 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      logic [CNT_W:0] reserve;
      reserve = '0;
      for (int k = 0; k < CLASSES; k++) begin
        if ((k != class_of(c)) && class_pending[k] && (class_count[k] == '0))
          reserve = reserve + 1'b1;
      end
      eligible[c] = req_valid[c] && running && !id_busy[req_id[c]] && !quiesce && ar_in_ready &&
          (({1'b0, total} + reserve) < (CNT_W + 1)'(MAX_OUT));
    end
  end

  // Round robin, the clients after the last grant first
  always_comb begin
    logic [CLIENTS-1:0] masked;
    logic [CLIENTS-1:0] pool;
    masked = eligible & ~rr_mask;
    pool   = (masked != '0) ? masked : eligible;
    grant  = pool & (~pool + 1'b1);
  end

  // ==========================================================================
  // AR queue
  // ==========================================================================
  logic [    AR_W-1:0] ar_in;
  logic [    AR_W-1:0] ar_out;
  logic                ar_out_valid;
  logic                ar_held;
  logic [AXI_ID_W-1:0] grant_id;
  logic [   TAG_W-1:0] grant_tag;
  logic                granted;
  logic [         1:0] ar_count;

  always_comb begin
    ar_in     = '0;
    grant_id  = '0;
    grant_tag = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        ar_in     = {req_id[c], req_addr[c], req_len[c]};
        grant_id  = req_id[c];
        grant_tag = req_tag[c];
      end
    end
  end

  assign granted = (grant != '0);

  ids_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .in_valid (granted),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_out_valid),
      .out_ready(m_axi_arvalid && m_axi_arready),
      .out_data (ar_out),
      .count    (ar_count)
  );

  // Under quiesce only an AR already shown to the fabric stays valid.
  assign m_axi_arvalid = ar_out_valid && (!quiesce || ar_held);
  assign {m_axi_arid, m_axi_araddr} = ar_out[AR_W-1:4];
  assign m_axi_arlen = {4'b0, ar_out[3:0]};

  // ==========================================================================
  // R input register
  // ==========================================================================
  logic                  r_valid;
  logic [  AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic                  r_err;
  logic                  r_last;
  logic                  r_done;

  // Responses always have a place, so ready only follows the reset.
  assign m_axi_rready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_id    <= '0;
      r_err   <= 1'b0;
      r_last  <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      r_valid <= m_axi_rvalid && m_axi_rready;
      r_id    <= m_axi_rid;
      r_err   <= m_axi_rresp[1];
      r_last  <= m_axi_rlast;
      ar_held <= m_axi_arvalid && !m_axi_arready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) r_data <= m_axi_rdata;
  end

  assign r_done = r_valid && r_last;

  // ==========================================================================
  // Response routing
  // ==========================================================================
  logic [CLIENTS-1:0] r_client;
  logic [  TAG_W-1:0] r_tag;
  logic               r_bsr;

  // The table read returns on a set-up ID and is told apart by its tag,
  // because ids_cmd uses tags 0 to 3 only.
  assign r_bsr = r_id[2] || (r_tag == BSR_TABLE_TAG);

  always_comb begin
    r_client = '0;
    if (r_id[5]) r_client[CL_REF] = r_valid;
    else if (r_id[4] && r_id[3]) r_client[CL_SPL] = r_valid;
    else if (r_id[4]) r_client[CL_COL] = r_valid;
    else if (r_bsr) r_client[CL_BSR] = r_valid;
    else r_client[CL_CMD] = r_valid;
  end

  assign r_tag = id_tag[r_id];

  assign cmd_rd.rsp_valid = r_client[CL_CMD];
  assign bsr_rd.rsp_valid = r_client[CL_BSR];
  assign col_rd.rsp_valid = r_client[CL_COL];
  assign ref_rd.rsp_valid = r_client[CL_REF];
  assign spl_rd.rsp_valid = r_client[CL_SPL];
  assign cmd_rd.rsp_data = r_data;
  assign bsr_rd.rsp_data = r_data;
  assign col_rd.rsp_data = r_data;
  assign ref_rd.rsp_data = r_data;
  assign spl_rd.rsp_data = r_data;
  assign cmd_rd.rsp_last = r_last;
  assign bsr_rd.rsp_last = r_last;
  assign col_rd.rsp_last = r_last;
  assign ref_rd.rsp_last = r_last;
  assign spl_rd.rsp_last = r_last;
  assign cmd_rd.rsp_err = r_err;
  assign bsr_rd.rsp_err = r_err;
  assign col_rd.rsp_err = r_err;
  assign ref_rd.rsp_err = r_err;
  assign spl_rd.rsp_err = r_err;
  assign cmd_rd.rsp_tag = r_tag;
  assign bsr_rd.rsp_tag = r_tag;
  assign col_rd.rsp_tag = r_tag;
  assign ref_rd.rsp_tag = r_tag;
  assign spl_rd.rsp_tag = r_tag;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  logic [CLASSES-1:0] class_grant;
  logic [CLASSES-1:0] class_done;

  always_comb begin
    class_grant = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) class_grant[class_of(c)] = 1'b1;
    end
    class_done = '0;
    if (r_done) class_done[r_id[5]?2 : r_id[4]?1 : 0] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      id_busy     <= '0;
      id_err      <= '0;
      total       <= '0;
      class_count <= '0;
      rr_mask     <= '0;
      running     <= 1'b0;
    end else begin
      running <= 1'b1;
      if (granted) rr_mask <= grant | (grant - 1'b1);
      total <= total + CNT_W'(granted) - CNT_W'(r_done);
      for (int k = 0; k < CLASSES; k++) begin
        class_count[k] <= class_count[k] + CNT_W'(class_grant[k]) - CNT_W'(class_done[k]);
      end
      for (int i = 0; i < IDS; i++) begin
        if (granted && (grant_id == AXI_ID_W'(i))) id_busy[i] <= 1'b1;
        else if (r_done && (r_id == AXI_ID_W'(i))) id_busy[i] <= 1'b0;
        if (r_valid && (r_id == AXI_ID_W'(i))) id_err[i] <= r_last ? 1'b0 : (id_err[i] | r_err);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (granted) id_tag[grant_id] <= grant_tag;
  end

  // One error event per burst, for units other than ids_cmd, which counts
  // its own from rsp_err.
  assign err_event = r_done && (id_err[r_id] || r_err) && (r_id[5] || r_id[4] || r_bsr);

  // ==========================================================================
  // Idle
  // ==========================================================================
  logic [CNT_W-1:0] issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued <= issued + CNT_W'(m_axi_arvalid && m_axi_arready) - CNT_W'(r_done);
    end
  end

  assign idle = (issued == '0) && !m_axi_arvalid && !r_valid;

  logic unused;
  assign unused = ^{ar_count, m_axi_rresp[0]};

endmodule
