// ============================================================================
// ids_axi_rd_chk.sv : read ID ownership, routing and issue assertions
// ============================================================================

module ids_axi_rd_chk
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     core_rst_n,
    input logic                     quiesce,
    input logic [         4:0]      req_valid,
    input logic [         4:0]      grant,
    input logic [         4:0][4:0] req_tag,
    input logic [         4:0]      rsp_valid,
    input logic [         4:0]      rsp_last,
    input logic [         4:0][4:0] rsp_tag,
    input logic [AXI_ID_W-1:0]      arid,
    input logic                     arvalid,
    input logic                     arready,
    input logic [AXI_ID_W-1:0]      rid,
    input logic                     rlast,
    input logic                     rvalid,
    input logic                     rready
);

  localparam int unsigned CLIENTS = 5;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned MAX_OUT = max_reads(SMALL);
  localparam int unsigned QUEUE = 4;

  logic live;
  logic ar_fire;
  logic r_beat;
  logic r_end;

  assign live    = rst_n && core_rst_n;
  assign ar_fire = arvalid && arready;
  assign r_beat  = rvalid && rready;
  assign r_end   = r_beat && rlast;

  // ==========================================================================
  // Reads open at the subordinate, owner per ID
  // ==========================================================================
  logic [  IDS-1:0]      open;
  logic [  IDS-1:0][2:0] owner_client;
  logic [  IDS-1:0][4:0] owner_tag;
  logic [      6:0]      reads;

  // ==========================================================================
  // Granted requests not yet issued, oldest first
  // ==========================================================================
  logic [QUEUE-1:0][2:0] queue_client;
  logic [QUEUE-1:0][4:0] queue_tag;
  logic [      2:0]      queued;
  logic [      2:0]      grant_client;
  logic                  granted;
  logic [      2:0]      free_slot;

  always_comb begin
    grant_client = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) grant_client = 3'(c);
    end
  end

  assign granted   = (grant != '0);
  assign free_slot = queued - 3'(ar_fire);

  always_ff @(posedge clk) begin
    if (!live) begin
      open   <= '0;
      reads  <= '0;
      queued <= '0;
    end else begin
      reads <= reads + 7'(ar_fire) - 7'(r_end);
      if (r_end) open[rid] <= 1'b0;
      if (ar_fire) begin
        open[arid]         <= 1'b1;
        owner_client[arid] <= queue_client[0];
        owner_tag[arid]    <= queue_tag[0];
      end
      for (int i = 0; i < QUEUE; i++) begin
        logic [2:0] slot;
        slot = 3'(i) + 3'(ar_fire);
        if (slot < 3'(QUEUE)) begin
          queue_client[i] <= queue_client[slot[1:0]];
          queue_tag[i]    <= queue_tag[slot[1:0]];
        end
      end
      if (granted && (free_slot < 3'(QUEUE))) begin
        queue_client[free_slot[1:0]] <= grant_client;
        queue_tag[free_slot[1:0]]    <= req_tag[grant_client];
      end
      queued <= queued + 3'(granted) - 3'(ar_fire);
    end
  end

  // Expected response one cycle after each R beat
  logic       expect_valid;
  logic [2:0] expect_client;
  logic [4:0] expect_tag;
  logic       expect_last;
  logic       expect_owned;

  always_ff @(posedge clk) begin
    if (!live) begin
      expect_valid <= 1'b0;
    end else begin
      expect_valid  <= r_beat;
      expect_owned  <= open[rid];
      expect_client <= owner_client[rid];
      expect_tag    <= owner_tag[rid];
      expect_last   <= rlast;
    end
  end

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

  // ==========================================================================
  // Ownership and limit
  // ==========================================================================
  a_one_grant :
  assert property (@(posedge clk) disable iff (!live)
    (grant & (grant - 1'b1)) == '0 && (grant & ~req_valid) == '0);

  a_id_once :
  assert property (@(posedge clk) disable iff (!live) ar_fire |-> !open[arid]);

  a_read_limit :
  assert property (@(posedge clk) disable iff (!live)
    reads <= 7'(MAX_OUT) && reads + 7'(queued) <= 7'(MAX_OUT));

  a_issue_granted :
  assert property (@(posedge clk) disable iff (!live) ar_fire |-> queued != '0);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!live) queued <= 3'd2);

  // Responses on set-up IDs are told apart by tag, so ids_cmd keeps below 4
  a_cmd_tags :
  assert property (@(posedge clk) disable iff (!live) req_valid[0] |-> req_tag[0] < 5'd4);

  a_id_range :
  assert property (@(posedge clk) disable iff (!live) ar_fire |-> id_of_client(
      queue_client[0], queue_tag[0], arid
  ));

  // ==========================================================================
  // Routing
  // ==========================================================================
  a_route_owner :
  assert property (@(posedge clk) disable iff (!live)
    expect_valid && expect_owned |->
      rsp_valid == (CLIENTS'(1) << expect_client) && rsp_tag[expect_client] == expect_tag &&
      rsp_last[expect_client] == expect_last);

  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!live) rsp_valid != '0 |-> expect_valid);

  // ==========================================================================
  // Progress
  // ==========================================================================
  a_issue_shown :
  assert property (@(posedge clk) disable iff (!live) queued != '0 && !quiesce |-> arvalid);

endmodule
