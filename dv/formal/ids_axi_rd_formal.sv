// ============================================================================
// ids_axi_rd_formal.sv : ids_axi_rd proof harness at its ports
// ============================================================================

module ids_axi_rd_formal
  import ids_pkg::*;
#(
    parameter bit          SMALL     = 1'b1,
    parameter int unsigned SET       = 0,
    parameter int unsigned AR_WAIT   = 2,
    parameter int unsigned ISSUE_MAX = 7
) (
    input logic clk,
    input logic quiesce,

    input logic [4:0]             req_valid,
    input logic [4:0][ADDR_W-1:0] req_addr,
    input logic [4:0][       3:0] req_len,
    input logic [4:0][       4:0] req_tag,

    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid
);

  localparam int unsigned CLIENTS = 5;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned MAX_OUT = max_reads(SMALL);
  localparam int unsigned QUEUE = 4;
  localparam int unsigned SET_OWNERSHIP = 0;
  localparam int unsigned SET_ROUTING = 1;
  localparam int unsigned SET_PROGRESS = 2;
  localparam int unsigned SET_LIMIT = 3;

  // ==========================================================================
  // Device under proof
  // ==========================================================================
  logic                rst_n;
  logic                idle;
  logic                err_event;
  logic [AXI_ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic                arvalid;
  logic                rready;

  ids_rd_if cmd_rd ();
  ids_rd_if bsr_rd ();
  ids_rd_if col_rd ();
  ids_rd_if ref_rd ();
  ids_rd_if spl_rd ();

  assign {spl_rd.req_valid, ref_rd.req_valid, col_rd.req_valid, bsr_rd.req_valid, cmd_rd.req_valid} = req_valid;
  assign {spl_rd.req_addr, ref_rd.req_addr, col_rd.req_addr, bsr_rd.req_addr, cmd_rd.req_addr} = req_addr;
  assign {spl_rd.req_len, ref_rd.req_len, col_rd.req_len, bsr_rd.req_len, cmd_rd.req_len} = req_len;
  assign {spl_rd.req_tag, ref_rd.req_tag, col_rd.req_tag, bsr_rd.req_tag, cmd_rd.req_tag} = req_tag;

  ids_axi_rd #(
      .SMALL(SMALL)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_rst_n   (rst_n),
      .quiesce      (quiesce),
      .idle         (idle),
      .err_event    (err_event),
      .cmd_rd       (cmd_rd),
      .bsr_rd       (bsr_rd),
      .col_rd       (col_rd),
      .ref_rd       (ref_rd),
      .spl_rd       (spl_rd),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  logic [CLIENTS-1:0] grant;
  logic [CLIENTS-1:0] rsp_valid;
  logic [CLIENTS-1:0] rsp_last;
  logic [CLIENTS-1:0][4:0] rsp_tag;

  assign grant = {
    spl_rd.req_ready, ref_rd.req_ready, col_rd.req_ready, bsr_rd.req_ready, cmd_rd.req_ready
  };
  assign rsp_valid = {
    spl_rd.rsp_valid, ref_rd.rsp_valid, col_rd.rsp_valid, bsr_rd.rsp_valid, cmd_rd.rsp_valid
  };
  assign rsp_last = {
    spl_rd.rsp_last, ref_rd.rsp_last, col_rd.rsp_last, bsr_rd.rsp_last, cmd_rd.rsp_last
  };
  assign rsp_tag = {spl_rd.rsp_tag, ref_rd.rsp_tag, col_rd.rsp_tag, bsr_rd.rsp_tag, cmd_rd.rsp_tag};

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // ==========================================================================
  // Reads open at the subordinate
  // ==========================================================================
  logic           ar_fire;
  logic           r_end;
  logic [IDS-1:0] open;
  logic [    6:0] reads;

  assign ar_fire = arvalid && arready;
  assign r_end   = rvalid && rready && rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open  <= '0;
      reads <= '0;
    end else begin
      reads <= reads + 7'(ar_fire) - 7'(r_end);
      if (r_end) open[rid] <= 1'b0;
      if (ar_fire) open[arid] <= 1'b1;
    end
  end

  // ==========================================================================
  // Granted requests not yet issued, oldest first
  // ==========================================================================
  logic [QUEUE-1:0][2:0] queue_client;
  logic [QUEUE-1:0][4:0] queue_tag;
  logic [QUEUE-1:0][7:0] queue_age;
  logic [      2:0]      queued;
  logic [      2:0]      grant_client;
  logic                  granted;

  always_comb begin
    grant_client = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) grant_client = 3'(c);
    end
  end

  assign granted = (grant != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int i = 0; i < QUEUE; i++) begin
        logic [2:0] slot;
        slot = 3'(i) + 3'(ar_fire);
        if (slot < 3'(QUEUE)) begin
          queue_client[i] <= queue_client[slot[1:0]];
          queue_tag[i]    <= queue_tag[slot[1:0]];
          queue_age[i]    <= queue_age[slot[1:0]] + 8'd1;
        end
      end
      if (granted && (queued - 3'(ar_fire) < 3'(QUEUE))) begin
        queue_client[2'(queued-3'(ar_fire))] <= grant_client;
        queue_tag[2'(queued-3'(ar_fire))]    <= req_tag[grant_client];
        queue_age[2'(queued-3'(ar_fire))]    <= '0;
      end
      queued <= queued + 3'(granted) - 3'(ar_fire);
    end
  end

  // ==========================================================================
  // Owner of one watched ID
  // ==========================================================================
  // The register is never written, so the solver picks the ID once.
  logic [AXI_ID_W-1:0] watch_id;
  logic                owned;
  logic [         2:0] owner_client;
  logic [         4:0] owner_tag;
  logic                beat_seen;
  logic                beat_last;
  logic                any_beat;

  always_ff @(posedge clk) watch_id <= watch_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned     <= 1'b0;
      beat_seen <= 1'b0;
      beat_last <= 1'b0;
      any_beat  <= 1'b0;
    end else begin
      if (ar_fire && (arid == watch_id)) begin
        owned        <= 1'b1;
        owner_client <= queue_client[0];
        owner_tag    <= queue_tag[0];
      end else if (r_end && (rid == watch_id)) begin
        owned <= 1'b0;
      end
      beat_seen <= rvalid && rready && (rid == watch_id);
      beat_last <= rlast;
      any_beat  <= rvalid && rready;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic [7:0] ar_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) ar_wait <= '0;
    else ar_wait <= (arvalid && !arready) ? ar_wait + 8'd1 : '0;
  end

  always_comb begin
    if (rst_n) begin
      e_read_open : assume (!rvalid || open[rid]);
      e_cmd_tags : assume (req_tag[0] < 5'd4);
      e_col_tags : assume (req_tag[2] < 5'd4);
      e_ref_tags : assume (req_tag[3] < 5'd4);
      e_spl_tags : assume (req_tag[4] < 5'd4);
      if (SET == SET_PROGRESS) begin
        e_no_quiesce : assume (!quiesce);
        e_ar_wait : assume (ar_wait < 8'(AR_WAIT) || !arvalid || arready);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The POC cycle-table read of ids_bsr (tag 4) is a set-up read on ID 0x00
  function automatic logic id_of_client(input logic [2:0] client, input logic [4:0] tag,
                                        input logic [AXI_ID_W-1:0] id);
    case (client)
      3'd0:    return id[5:2] == 4'h0;
      3'd1:    return (tag == 5'd4) ? id == '0 : id[5:2] == 4'h1;
      3'd2:    return id[5:3] == 3'b010;
      3'd4:    return id[5:3] == 3'b011;
      default: return id[5] == 1'b1;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (SET == SET_OWNERSHIP) begin
        p_one_grant : assert ((grant & (grant - 1'b1)) == '0 && (grant & ~req_valid) == '0);
        p_id_once : assert (!ar_fire || !open[arid]);
        p_issue_granted : assert (!ar_fire || queued != '0);
        p_queue_bound : assert (queued <= 3'd2);
        p_id_range : assert (!ar_fire || id_of_client(queue_client[0], queue_tag[0], arid));
      end
      if (SET == SET_LIMIT) begin
        p_read_limit : assert (reads <= 7'(MAX_OUT) && reads + 7'(queued) <= 7'(MAX_OUT));
      end
      if (SET == SET_ROUTING) begin
        p_route_owner :
        assert (!beat_seen || !owned ||
                                (rsp_valid == (CLIENTS'(1) << owner_client) &&
                                 rsp_tag[owner_client] == owner_tag &&
                                 rsp_last[owner_client] == beat_last));
        p_no_stray_response : assert (rsp_valid == '0 || any_beat);
      end
      if (SET == SET_PROGRESS) begin
        p_issue_bound : assert (queued == '0 || queue_age[0] < 8'(ISSUE_MAX));
      end
    end
  end

endmodule
