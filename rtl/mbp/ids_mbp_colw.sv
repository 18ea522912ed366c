// ============================================================================
// ids_mbp_colw.sv : co-located motion record writes
// ============================================================================

module ids_mbp_colw
  import ids_pkg::*;
  import ids_mbp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pic_start,
    input  logic            [ADDR_W-1:0] motion_base,
    input  logic                         res_valid,
    output logic                         res_ready,
    // Only some fields of the shared record are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  res_t                         res,
    /* verilator lint_on UNUSEDSIGNAL */
           ids_wr_if.client              wr,
    output logic                         col_done,
    output logic                         axi_err
);

  localparam int unsigned REC_DEPTH = 2;
  localparam int unsigned TAGS = 16;

  typedef struct packed {
    col_rec_t             rec;
    logic [MB_ADDR_W-1:0] mb_addr;
    logic                 last;
  } entry_t;

  // ==========================================================================
  // Record from the macroblock result
  // ==========================================================================
  entry_t entry_in;

  always_comb begin
    logic use_l1;
    logic conceal;
    conceal = (res.info.mb_class == MBC_CONCEAL);
    entry_in = '0;
    entry_in.mb_addr = res.info.mb_addr;
    entry_in.last    = res.info.last;
    for (int b = 0; b < 16; b++) begin
      use_l1 = !res.pred[0][b/4] && res.pred[1][b/4];
      entry_in.rec[b].field = res.info.field;
      entry_in.rec[b].intra = res.info.intra || res.grey;
      if (res.pred[use_l1][b/4]) begin
        entry_in.rec[b].pred    = 1'b1;
        entry_in.rec[b].list1   = use_l1;
        entry_in.rec[b].ref_idx = conceal ? 5'd0 : res.ref_idx[use_l1][b/4];
        entry_in.rec[b].slot    = res.slot[use_l1][b/4];
        entry_in.rec[b].parity  = !conceal && res.parity[use_l1][b/4];
        entry_in.rec[b].mv      = res.mv[use_l1][b];
      end
    end
  end

  // ==========================================================================
  // Queue and bursts
  // ==========================================================================
  // One eight-beat burst per record when the record is 128-byte aligned,
  // else two four-beat bursts, so that no burst crosses a 4 KB boundary.
  logic                q_valid;
  logic                q_ready;
  entry_t              q_entry;
  logic   [ADDR_W-1:0] rec_addr;
  logic                split;
  logic                req_sent;
  logic                req_second;
  logic   [       2:0] beat;
  logic   [  TAGS-1:0] tag_busy;
  logic   [       3:0] tag;
  logic                last_seen;
  logic                done_sent;

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  ids_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(REC_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (res_valid),
      .in_ready (res_ready),
      .in_data  (entry_in),
      .out_valid(q_valid),
      .out_ready(q_ready),
      .out_data (q_entry),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rec_addr     = motion_base + (ADDR_W'(q_entry.mb_addr) << 7);
  assign split        = rec_addr[6];

  // The second request of a split record goes out after the first burst's
  // data, as write data follows request order.
  // Each burst takes its own tag, and a tag is reused only after its
  // response, so at most sixteen writes are outstanding.
  assign wr.req_valid = q_valid && !req_sent && !tag_busy[tag];
  assign wr.req_addr  = req_second ? (rec_addr + 40'd64) : rec_addr;
  assign wr.req_len   = split ? 4'd3 : 4'd7;
  assign wr.req_tag   = 5'(tag);
  assign wr.dat_valid = q_valid && req_sent;
  assign wr.dat_data  = q_entry.rec[2*beat+:2];
  assign wr.dat_strb  = '1;
  assign wr.dat_last  = split ? (beat[1:0] == 2'd3) : (beat == 3'd7);
  assign q_ready      = wr.dat_valid && wr.dat_ready && (beat == 3'd7);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_sent   <= 1'b0;
      req_second <= 1'b0;
      beat       <= '0;
    end else begin
      if (wr.req_valid && wr.req_ready) req_sent <= 1'b1;
      if (wr.dat_valid && wr.dat_ready) begin
        beat <= beat + 1'b1;
        if (wr.dat_last) begin
          req_sent   <= 1'b0;
          req_second <= split && (beat == 3'd3);
        end
      end
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  logic req_fire;

  assign req_fire = wr.req_valid && wr.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy  <= '0;
      tag       <= '0;
      last_seen <= 1'b0;
      done_sent <= 1'b0;
      col_done  <= 1'b0;
      axi_err   <= 1'b0;
    end else begin
      col_done <= 1'b0;
      axi_err  <= wr.rsp_valid && wr.rsp_err;
      if (wr.rsp_valid) tag_busy[wr.rsp_tag[3:0]] <= 1'b0;
      if (req_fire) begin
        tag_busy[tag] <= 1'b1;
        tag           <= tag + 1'b1;
      end
      if (q_ready && q_entry.last) last_seen <= 1'b1;
      if (pic_start) begin
        last_seen <= 1'b0;
        done_sent <= 1'b0;
      end else if (last_seen && !done_sent && (tag_busy == '0)) begin
        col_done  <= 1'b1;
        done_sent <= 1'b1;
      end
    end
  end

endmodule
